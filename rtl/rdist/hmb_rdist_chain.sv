// =============================================================================
// hmb_rdist_chain.sv : one repair chain streamer and check
// =============================================================================

module hmb_rdist_chain
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned CHAIN = 0
) (
    input logic clk,
    input logic rst_n,

    // load control
    input  logic start,
    output logic finished,
    output logic mismatch,

    // word fetch
    output logic                     fetch_req,
    output logic      [COLLAR_W-1:0] fetch_addr,
    input  logic                     fetch_take,
    input  logic                     word_valid,
    input  rrf_word_t                word,

    // chain pins
    output logic shift,
    output logic head,
    input  logic tail
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned LAST = chain_last(CHAIN);
  localparam int unsigned LEN = CHAIN_LEN[CHAIN];
  localparam int unsigned TOTAL = LEN + CHAIN_HDR_W;
  localparam int unsigned COUNT_W = $clog2(TOTAL + 1);
  localparam int unsigned HDR_IDX_W = $clog2(CHAIN_HDR_W);
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned FIELD_W = 4;
  localparam int unsigned STREAM_W = 2 ** FIELD_W;
  localparam logic [CHAIN_HDR_W-1:0] HEADER = CHAIN_HEADER | CHAIN_HDR_W'(CHAIN);

  // Largest spare counts and field widths of the collars walked. Each starts
  // at 1 to avoid empty vectors, and the other descriptor fields are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic desc_t widest_image();
    desc_t       widest;
    desc_t       desc;
    int unsigned id;
    widest = '{spare_rows: 1, spare_cols: 1, row_bits: 1, io_bits: 1, default: '0};
    id     = LAST;
    for (int unsigned step = 0; step < NUM_COLLARS && id != NUM_COLLARS; step++) begin
      desc = desc_of(COLLAR_W'(id));
      if (desc.img_len != '0) begin
        if (desc.spare_rows > widest.spare_rows) widest.spare_rows = desc.spare_rows;
        if (desc.spare_cols > widest.spare_cols) widest.spare_cols = desc.spare_cols;
        if (desc.row_bits > widest.row_bits) widest.row_bits = desc.row_bits;
        if (desc.io_bits > widest.io_bits) widest.io_bits = desc.io_bits;
      end
      id = chain_prev(id);
    end
    return widest;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffered words keep only the spares and address bits that some collar of
  // the chain streams.
  localparam desc_t WIDEST = widest_image();
  localparam int unsigned ROWS_MAX = int'(WIDEST.spare_rows);
  localparam int unsigned COLS_MAX = int'(WIDEST.spare_cols);
  localparam int unsigned ROW_BITS_MAX = int'(WIDEST.row_bits);
  localparam int unsigned IO_BITS_MAX = int'(WIDEST.io_bits);
  localparam int unsigned ADDR_BITS_MAX = (ROW_BITS_MAX > IO_BITS_MAX) ? ROW_BITS_MAX : IO_BITS_MAX;

  // a kept field must come from the word and fit the bit counter
  if (ADDR_BITS_MAX > ROW_W || ADDR_BITS_MAX + 1 > STREAM_W) begin : g_bad_field
    $error("hmb_rdist_chain: a kept field of %0d bits does not fit", ADDR_BITS_MAX + 1);
  end

  // ===========================================================================
  // Kept image
  // ===========================================================================
  typedef struct packed {
    logic [ROW_BITS_MAX-1:0] addr;
    logic                    valid;
  } row_spare_t;

  typedef struct packed {
    logic [IO_BITS_MAX-1:0] addr;
    logic                   valid;
  } col_spare_t;

  typedef struct packed {
    col_spare_t [COLS_MAX-1:0] col;
    row_spare_t [ROWS_MAX-1:0] row;
  } image_t;

  // The fused and fresh flags and the high address bits are left behind.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic image_t image_of(input rrf_word_t rrf_word);
    image_t image;
    for (int spare = 0; spare < ROWS_MAX; spare++) begin
      image.row[spare].addr  = rrf_word.row[spare].addr[ROW_BITS_MAX-1:0];
      image.row[spare].valid = rrf_word.row[spare].valid;
    end
    for (int spare = 0; spare < COLS_MAX; spare++) begin
      image.col[spare].addr  = rrf_word.col[spare].addr[IO_BITS_MAX-1:0];
      image.col[spare].valid = rrf_word.col[spare].valid;
    end
    return image;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Load state
  // ===========================================================================
  logic               running;
  logic [COUNT_W-1:0] count;
  logic               in_header;
  logic               count_end;
  logic               shift_next;
  logic               head_next;
  logic               image_bit;
  logic               tail_valid;
  logic               tail_bit;
  logic               finish;

  assign in_header = (count < COUNT_W'(CHAIN_HDR_W));
  assign count_end = (count == COUNT_W'(TOTAL));
  assign finish    = running && count_end && !shift && !tail_valid;

  // ===========================================================================
  // Collar walk
  // ===========================================================================
  logic        [COLLAR_W-1:0] walk_id;
  logic                       walk_more;
  logic                       walk_skip;
  logic                       walk_advance;
  int unsigned                walk_prev;
  logic        [         1:0] pending;
  logic        [         1:0] buffered;

  assign walk_skip = (desc_of(walk_id).img_len == '0);
  assign walk_prev = chain_prev(int'(walk_id));
  assign fetch_req = running && walk_more && !walk_skip && ((pending + buffered) < 2'(BUF_DEPTH));
  assign fetch_addr = walk_id;
  assign walk_advance = running && walk_more && (walk_skip || fetch_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_id   <= '0;
      walk_more <= 1'b0;
      pending   <= '0;
    end else if (start) begin
      walk_id   <= COLLAR_W'(LAST);
      walk_more <= (LAST != NUM_COLLARS);
      pending   <= '0;
    end else begin
      if (walk_advance) begin
        walk_id   <= COLLAR_W'(walk_prev);
        walk_more <= (walk_prev != NUM_COLLARS);
      end
      pending <= pending + 2'(fetch_take) - 2'(word_valid);
    end
  end

  // ===========================================================================
  // Word buffer
  // ===========================================================================
  // The collar ID is written when the read is taken and the word when it
  // returns. Reads return in order and at most two are in the buffer or in
  // flight, so the three pointers never pass each other.
  logic   [BUF_DEPTH-1:0][COLLAR_W-1:0] entry_id;
  image_t [BUF_DEPTH-1:0]               entry_word;
  logic                                 take_ptr;
  logic                                 write_ptr;
  logic                                 read_ptr;
  logic                                 buffer_pop;
  logic   [ COLLAR_W-1:0]               buffer_id;
  image_t                               buffer_word;

  assign buffer_id   = entry_id[read_ptr];
  assign buffer_word = entry_word[read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_ptr  <= 1'b0;
      write_ptr <= 1'b0;
      read_ptr  <= 1'b0;
      buffered  <= '0;
    end else if (start) begin
      take_ptr  <= 1'b0;
      write_ptr <= 1'b0;
      read_ptr  <= 1'b0;
      buffered  <= '0;
    end else begin
      take_ptr  <= take_ptr ^ fetch_take;
      write_ptr <= write_ptr ^ word_valid;
      read_ptr  <= read_ptr ^ buffer_pop;
      buffered  <= buffered + 2'(word_valid) - 2'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_take) begin
      entry_id[take_ptr] <= walk_id;
    end
    if (word_valid) begin
      entry_word[write_ptr] <= image_of(word);
    end
  end

  // ===========================================================================
  // Image walker
  // ===========================================================================
  logic                       image_valid;
  image_t                     image_word;
  logic   [  SPARE_CNT_W-1:0] image_rows;
  logic   [  SPARE_CNT_W-1:0] image_cols;
  logic   [              3:0] image_row_bits;
  logic   [              3:0] image_io_bits;
  logic                       field_col;
  logic   [      SPARE_W-1:0] field_index;
  logic   [      FIELD_W-1:0] bit_pos;
  logic                       field_valid;
  logic   [ADDR_BITS_MAX-1:0] field_addr;
  logic   [              3:0] field_width;
  logic   [     STREAM_W-1:0] field_stream;
  logic                       field_last_bit;
  logic                       field_next_row;
  logic                       field_next_col;
  logic                       image_step;
  logic                       image_end;
  logic   [  SPARE_CNT_W-1:0] head_rows;
  logic   [  SPARE_CNT_W-1:0] head_cols;
  logic   [              3:0] head_row_bits;
  logic   [              3:0] head_io_bits;

  assign field_valid = field_col ? image_word.col[field_index].valid
                                 : image_word.row[field_index].valid;
  assign field_addr = field_col ? ADDR_BITS_MAX'(image_word.col[field_index].addr)
                                : ADDR_BITS_MAX'(image_word.row[field_index].addr);
  assign field_width = field_col ? image_io_bits : image_row_bits;
  assign field_last_bit = (bit_pos == field_width);
  assign field_stream = STREAM_W'({field_addr, field_valid});
  assign image_bit = field_stream[bit_pos];

  assign field_next_row = !field_col && ((SPARE_CNT_W'(field_index) + 1'b1) < image_rows);
  assign field_next_col = field_col ? ((SPARE_CNT_W'(field_index) + 1'b1) < image_cols)
                                    : (image_cols != '0);
  assign image_end = field_last_bit && !field_next_row && !field_next_col;

  assign image_step = shift_next && !in_header;
  assign buffer_pop = (buffered != '0) && (!image_valid || (image_step && image_end));
  assign head_rows = desc_of(buffer_id).spare_rows;
  assign head_cols = desc_of(buffer_id).spare_cols;
  assign head_row_bits = desc_of(buffer_id).row_bits;
  assign head_io_bits = desc_of(buffer_id).io_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      image_valid <= 1'b0;
      field_col   <= 1'b0;
      field_index <= '0;
      bit_pos     <= '0;
    end else if (start) begin
      image_valid <= 1'b0;
      field_col   <= 1'b0;
      field_index <= '0;
      bit_pos     <= '0;
    end else if (buffer_pop) begin
      image_valid <= 1'b1;
      field_col   <= (head_rows == '0);
      field_index <= '0;
      bit_pos     <= '0;
    end else if (image_step) begin
      if (!field_last_bit) begin
        bit_pos <= bit_pos + 1'b1;
      end else if (field_next_row) begin
        field_index <= field_index + 1'b1;
        bit_pos     <= '0;
      end else if (field_next_col) begin
        field_col   <= 1'b1;
        field_index <= field_col ? field_index + 1'b1 : '0;
        bit_pos     <= '0;
      end else begin
        image_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop) begin
      image_word     <= buffer_word;
      image_rows     <= head_rows;
      image_cols     <= head_cols;
      image_row_bits <= head_row_bits;
      image_io_bits  <= head_io_bits;
    end
  end

  // ===========================================================================
  // Shift and head
  // ===========================================================================
  assign shift_next = running && !count_end && (in_header || image_valid);
  assign head_next  = in_header ? HEADER[count[HDR_IDX_W-1:0]] : image_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      count      <= '0;
      shift      <= 1'b0;
      head       <= 1'b0;
      tail_valid <= 1'b0;
      tail_bit   <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
        count   <= '0;
      end else begin
        if (finish) begin
          running <= 1'b0;
        end
        count <= count + COUNT_W'(shift_next);
      end
      shift      <= shift_next;
      head       <= shift_next ? head_next : 1'b0;
      tail_valid <= shift;
      tail_bit   <= shift ? tail : 1'b0;
    end
  end

  // ===========================================================================
  // Chain check
  // ===========================================================================
  logic [         31:0] tail_crc;
  logic [         31:0] expect_crc;
  logic [         31:0] image_crc;
  logic                 loaded;
  logic                 expect_header;
  logic [HDR_IDX_W-1:0] expect_index;

  assign expect_header = (count >= COUNT_W'(LEN));
  assign expect_index  = HDR_IDX_W'(count - COUNT_W'(LEN));

  // The image CRC is kept after a load and seeds the expected CRC of the next
  // one, so no separate copy of it is stored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_crc   <= '1;
      expect_crc <= '1;
      image_crc  <= '1;
      loaded     <= 1'b0;
      finished   <= 1'b0;
      mismatch   <= 1'b0;
    end else begin
      finished <= finish;
      if (start) begin
        tail_crc   <= '1;
        expect_crc <= loaded ? image_crc : '1;
        image_crc  <= '1;
        mismatch   <= 1'b0;
      end else begin
        if (tail_valid) begin
          tail_crc <= crc32_bit(tail_crc, tail_bit);
        end
        if (shift_next && expect_header) begin
          expect_crc <= crc32_bit(expect_crc, HEADER[expect_index]);
        end else if (shift_next && !loaded) begin
          expect_crc <= crc32_bit(expect_crc, 1'b0);
        end
        if (image_step) begin
          image_crc <= crc32_bit(image_crc, image_bit);
        end
        if (finish) begin
          mismatch <= (tail_crc != expect_crc);
          loaded   <= 1'b1;
        end
      end
    end
  end

endmodule
