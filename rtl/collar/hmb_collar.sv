// =============================================================================
// hmb_collar.sv : SRAM test collar with repair remap
// =============================================================================

module hmb_collar
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter geom_t GEOM = '{width: 8'd1, read_lat: 2'd1, default: '0}
) (
    input logic clk,
    input logic rst_n,

    // collar ID, tied at the instance
    input logic [COLLAR_W-1:0] collar_id,

    // test hop, chain segment and release
    hmb_collar_if.collar bus,

    // functional port
    input  logic               func_req,
    input  logic               func_we,
    input  logic [PORT_AW-1:0] func_addr,
    input  logic [PORT_DW-1:0] func_wdata,
    input  logic [PORT_DW-1:0] func_wmask,
    output logic [PORT_DW-1:0] func_rdata,
    output logic               func_busy,

    // SRAM macro port
    output logic                mem_req,
    output logic                mem_we,
    output logic [ PORT_AW-1:0] mem_addr,
    output logic                mem_spare_row_en,
    output logic [ SPARE_W-1:0] mem_spare_row,
    output logic [PORT_MDW-1:0] mem_wdata,
    output logic [PORT_MDW-1:0] mem_wmask,
    input  logic [PORT_MDW-1:0] mem_rdata
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  function automatic logic [PORT_DW-1:0] io_mask(input int unsigned width);
    logic [PORT_DW-1:0] mask;
    for (int b = 0; b < PORT_DW; b++) begin
      mask[b] = b < width;
    end
    return mask;
  endfunction

  localparam int unsigned WIDTH = int'(GEOM.width);
  localparam int unsigned MUX_LOG2 = int'(GEOM.mux_log2);
  localparam int unsigned READ_LAT = int'(GEOM.read_lat);
  localparam int unsigned NUM_ROW_SPARES = int'(GEOM.spare_rows);
  localparam int unsigned NUM_COL_SPARES = int'(GEOM.spare_cols);
  localparam int unsigned ROW_BITS = int'(GEOM.row_bits);
  localparam int unsigned IO_BITS = int'(GEOM.io_bits);
  localparam int unsigned IMG_LEN = int'(GEOM.img_len);
  localparam int unsigned ROW_FIELD_W = 1 + ROW_BITS;
  localparam int unsigned COL_FIELD_W = 1 + IO_BITS;
  localparam int unsigned COL_BASE = NUM_ROW_SPARES * ROW_FIELD_W;
  localparam int unsigned LAYOUT_LEN = COL_BASE + NUM_COL_SPARES * COL_FIELD_W;

  localparam logic [PORT_DW-1:0] IO_MASK = io_mask(WIDTH);

  if (WIDTH == 0 || WIDTH > PORT_DW) begin : g_bad_width
    $error("hmb_collar: width out of range");
  end
  if (READ_LAT < 1 || READ_LAT > 3) begin : g_bad_latency
    $error("hmb_collar: read latency out of range");
  end
  if (IMG_LEN != LAYOUT_LEN || IMG_LEN == 1) begin : g_bad_image
    $error("hmb_collar: img_len does not match the spare layout");
  end

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic               hit;
    logic [SPARE_W-1:0] index;
  } row_remap_t;

  // expected polarity of the even and odd IOs
  typedef logic [1:0] polarity_t;

  typedef struct packed {
    logic               write;
    logic [PORT_AW-1:0] addr;
    polarity_t          polarity;
    logic [TAG_W-1:0]   tag;
  } cmd_data_t;

  typedef struct packed {
    logic               req;
    logic               we;
    logic [PORT_AW-1:0] addr;
    polarity_t          polarity;
  } port_t;

  typedef struct packed {
    logic             read;
    logic             last;
    polarity_t        polarity;
    logic [TAG_W-1:0] tag;
  } expect_t;

  // ===========================================================================
  // Repair register
  // ===========================================================================
  logic [SPARE_ROWS-1:0]            row_valid;
  logic [SPARE_ROWS-1:0][ROW_W-1:0] row_addr;
  logic [SPARE_COLS-1:0]            col_valid;
  logic [SPARE_COLS-1:0][ IO_W-1:0] col_io;

  if (IMG_LEN == 0) begin : g_no_image
    assign bus.chain_so = bus.chain_si;
    assign row_valid    = '0;
    assign row_addr     = '0;
    assign col_valid    = '0;
    assign col_io       = '0;
  end else begin : g_image
    logic [IMG_LEN-1:0] image_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        image_q <= '0;
      end else if (bus.chain_shift) begin
        image_q <= {bus.chain_si, image_q[IMG_LEN-1:1]};
      end
    end

    assign bus.chain_so = image_q[0];

    for (genvar i = 0; i < SPARE_ROWS; i++) begin : g_row
      if (i < NUM_ROW_SPARES) begin : g_used
        assign row_valid[i] = image_q[i*ROW_FIELD_W];
        assign row_addr[i]  = ROW_W'(image_q[i*ROW_FIELD_W+1+:ROW_BITS]);
      end else begin : g_absent
        assign row_valid[i] = 1'b0;
        assign row_addr[i]  = '0;
      end
    end

    for (genvar j = 0; j < SPARE_COLS; j++) begin : g_col
      if (j < NUM_COL_SPARES) begin : g_used
        assign col_valid[j] = image_q[COL_BASE+j*COL_FIELD_W];
        assign col_io[j]    = IO_W'(image_q[COL_BASE+j*COL_FIELD_W+1+:IO_BITS]);
      end else begin : g_absent
        assign col_valid[j] = 1'b0;
        assign col_io[j]    = '0;
      end
    end
  end

  // ===========================================================================
  // Remap helpers
  // ===========================================================================
  // column spare decode, an IO index past the width selects nothing
  logic [SPARE_COLS-1:0][PORT_DW-1:0] col_sel;

  always_comb begin
    col_sel = '0;
    for (int j = 0; j < SPARE_COLS; j++) begin
      for (int k = 0; k < WIDTH; k++) begin
        col_sel[j][k] = col_valid[j] && col_io[j] == IO_W'(k);
      end
    end
  end

  // row spare lookup, higher index wins
  function automatic row_remap_t row_lookup(input logic [ROW_W-1:0] row);
    row_remap_t result;
    result = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (row_valid[i] && row_addr[i] == row) begin
        result.hit   = 1'b1;
        result.index = SPARE_W'(i);
      end
    end
    return result;
  endfunction

  // spare IO lanes of a word
  function automatic logic [SPARE_COLS-1:0] spare_lanes(input logic [PORT_DW-1:0] word);
    logic [SPARE_COLS-1:0] lanes;
    for (int j = 0; j < SPARE_COLS; j++) begin
      lanes[j] = |(word & col_sel[j]);
    end
    return lanes;
  endfunction

  // Column spares that name an IO below the width. A test word only holds
  // two polarities, so its spare lanes are picked by the IO's parity instead
  // of the full decode.
  logic [SPARE_COLS-1:0] col_used;

  always_comb begin
    for (int j = 0; j < SPARE_COLS; j++) begin
      col_used[j] = col_valid[j] && col_io[j] < IO_W'(WIDTH);
    end
  end

  function automatic logic [SPARE_COLS-1:0] test_lanes(input polarity_t polarity);
    logic [SPARE_COLS-1:0] lanes;
    for (int j = 0; j < SPARE_COLS; j++) begin
      lanes[j] = col_used[j] && polarity[col_io[j][0]];
    end
    return lanes;
  endfunction

  // background polarity of the even and odd IOs
  function automatic polarity_t background(input logic data, input bg_e bg, input logic row_par,
                                           input logic col_par);
    polarity_t polarity;
    logic      col_stripe;
    logic      bg_bit;
    for (int b = 0; b < 2; b++) begin
      col_stripe = (MUX_LOG2 == 0) ? b[0] : col_par;
      case (bg)
        BG_CHECKER:    bg_bit = row_par ^ col_stripe;
        BG_ROW_STRIPE: bg_bit = row_par;
        BG_COL_STRIPE: bg_bit = col_stripe;
        default:       bg_bit = 1'b0;
      endcase
      polarity[b] = data ^ bg_bit;
    end
    return polarity;
  endfunction

  // IO word from the two polarities
  function automatic logic [PORT_DW-1:0] expand(input polarity_t polarity);
    logic [PORT_DW-1:0] word;
    for (int b = 0; b < PORT_DW; b++) begin
      word[b] = polarity[b%2];
    end
    return word & IO_MASK;
  endfunction

  // ===========================================================================
  // Read data with column repair
  // ===========================================================================
  logic [PORT_DW-1:0] read_word;

  always_comb begin
    read_word = mem_rdata[PORT_DW-1:0] & IO_MASK;
    for (int j = 0; j < SPARE_COLS; j++) begin
      for (int k = 0; k < WIDTH; k++) begin
        if (col_sel[j][k]) begin
          read_word[k] = mem_rdata[PORT_DW+j];
        end
      end
    end
  end

  assign func_rdata = read_word;

  // ===========================================================================
  // Command register and selection
  // ===========================================================================
  // Only the command kind is reset. The payload flops load every cycle and
  // are read only under an OP or END kind. The background fields are folded
  // into the two IO polarities before the register, which is all that the
  // write word and the compare need.
  cmd_t      cmd_in;
  cmd_kind_e cmd_kind_q;
  cmd_data_t cmd_data_d;
  cmd_data_t cmd_data_q;
  logic      select_hit;
  logic      selected_q;
  logic      check_last;

  assign cmd_in     = bus.cmd;
  assign select_hit = cmd_in.kind == CMD_SELECT && cmd_in.addr[COLLAR_W-1:0] == collar_id;

  always_comb begin
    cmd_data_d.write    = cmd_in.write;
    cmd_data_d.addr     = PORT_AW'(cmd_in.addr);
    cmd_data_d.polarity = background(cmd_in.data, cmd_in.bg, cmd_in.row_par, cmd_in.col_par);
    cmd_data_d.tag      = cmd_in.tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_kind_q <= CMD_IDLE;
    end else begin
      cmd_kind_q <= cmd_in.kind;
    end
  end

  always_ff @(posedge clk) begin
    cmd_data_q <= cmd_data_d;
  end

  // SELECT wins over the END leaving in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected_q <= 1'b0;
    end else if (select_hit) begin
      selected_q <= 1'b1;
    end else if (check_last) begin
      selected_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Test port stage
  // ===========================================================================
  logic    op_valid;
  logic    end_valid;
  port_t   port_d;
  port_t   port_q;
  expect_t expect_d;

  assign op_valid  = cmd_kind_q == CMD_OP;
  assign end_valid = cmd_kind_q == CMD_END;

  // A read registers zero polarities, so that its write data is zero.
  always_comb begin
    port_d = '0;
    if (op_valid) begin
      port_d.req  = 1'b1;
      port_d.we   = cmd_data_q.write;
      port_d.addr = cmd_data_q.addr;
      if (cmd_data_q.write) begin
        port_d.polarity = cmd_data_q.polarity;
      end
    end
  end

  always_comb begin
    expect_d          = '0;
    expect_d.read     = op_valid && !cmd_data_q.write;
    expect_d.last     = end_valid;
    expect_d.polarity = cmd_data_q.polarity;
    expect_d.tag      = cmd_data_q.tag;
  end

  // SRAM port register, request reset only
  logic  port_req_q;
  port_t port_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_req_q <= 1'b0;
    end else begin
      port_req_q <= port_d.req;
    end
  end

  always_ff @(posedge clk) begin
    port_data_q <= port_d;
  end

  always_comb begin
    port_q     = port_data_q;
    port_q.req = port_req_q;
  end

  // ===========================================================================
  // Expected-data delay line
  // ===========================================================================
  // The read and last flags are reset, and they qualify the rest of a stage.
  logic    [READ_LAT:0] expect_read_q;
  logic    [READ_LAT:0] expect_last_q;
  expect_t [READ_LAT:0] expect_data_q;
  expect_t              check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_read_q <= '0;
      expect_last_q <= '0;
    end else begin
      expect_read_q <= {expect_read_q[READ_LAT-1:0], expect_d.read};
      expect_last_q <= {expect_last_q[READ_LAT-1:0], expect_d.last};
    end
  end

  always_ff @(posedge clk) begin
    expect_data_q <= {expect_data_q[READ_LAT-1:0], expect_d};
  end

  always_comb begin
    check      = expect_data_q[READ_LAT];
    check.read = expect_read_q[READ_LAT];
    check.last = expect_last_q[READ_LAT];
  end

  assign check_last = check.last;

  // ===========================================================================
  // Compare and fail word
  // ===========================================================================
  logic  [PORT_DW-1:0] expected;
  logic  [PORT_DW-1:0] miscompare;
  fail_t               fail_d;
  fail_t               fail_q;
  logic                fail_valid_q;
  logic                fail_last_q;
  fail_t               fail_data_q;

  assign expected   = expand(check.polarity);
  assign miscompare = (read_word ^ expected) & IO_MASK;

  // A read that compares clean has zero bits anyway, so the bits are gated by
  // the read flag alone and not by the miscompare reduction.
  always_comb begin
    fail_d = '0;
    if (check.last) begin
      fail_d.last = 1'b1;
      fail_d.tag  = check.tag;
    end else if (check.read) begin
      fail_d.valid = |miscompare;
      fail_d.tag   = fail_d.valid ? check.tag : '0;
      fail_d.bits  = DATA_W'(miscompare);
    end
  end

  // Fail word register, valid and last reset only. The collar ID is a
  // constant, so it is gated onto the word after the register instead of
  // being stored with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      fail_last_q  <= 1'b0;
    end else begin
      fail_valid_q <= fail_d.valid;
      fail_last_q  <= fail_d.last;
    end
  end

  always_ff @(posedge clk) begin
    fail_data_q <= fail_d;
  end

  always_comb begin
    fail_q        = fail_data_q;
    fail_q.valid  = fail_valid_q;
    fail_q.last   = fail_last_q;
    fail_q.collar = (fail_valid_q || fail_last_q) ? collar_id : '0;
  end

  assign bus.fail = fail_q;

  // ===========================================================================
  // Functional port and SRAM port mux
  // ===========================================================================
  logic       func_access;
  row_remap_t func_spare;
  row_remap_t test_spare;

  assign func_busy   = !rst_n || !bus.repair_done || selected_q || select_hit;
  assign func_access = func_req && !func_busy;
  assign func_spare  = row_lookup(ROW_W'(func_addr >> MUX_LOG2));

  // The test row lookup and spare lanes follow the port register, which then
  // holds only the address and the polarities. The repair register does not
  // shift while a memory is under test.
  assign test_spare  = port_q.req ? row_lookup(ROW_W'(port_q.addr >> MUX_LOG2)) : '0;

  always_comb begin
    if (selected_q) begin
      mem_req          = port_q.req;
      mem_we           = port_q.we;
      mem_addr         = port_q.addr;
      mem_spare_row_en = test_spare.hit;
      mem_spare_row    = test_spare.index;
      mem_wdata        = {test_lanes(port_q.polarity), expand(port_q.polarity)};
      mem_wmask        = {col_used & {SPARE_COLS{port_q.we}}, IO_MASK & {PORT_DW{port_q.we}}};
    end else begin
      mem_req          = func_access;
      mem_we           = func_access && func_we;
      mem_addr         = func_addr;
      mem_spare_row_en = func_spare.hit;
      mem_spare_row    = func_spare.index;
      mem_wdata        = {spare_lanes(func_wdata), func_wdata & IO_MASK};
      mem_wmask        = {spare_lanes(func_wmask), func_wmask & IO_MASK};
    end
  end

endmodule
