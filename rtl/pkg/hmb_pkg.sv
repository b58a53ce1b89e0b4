// =============================================================================
// hmb_pkg.sv : shared widths, formats and codes
// =============================================================================

package hmb_pkg;

  // ===========================================================================
  // Limits
  // ===========================================================================
  localparam int unsigned MAX_COLLARS = 256;
  localparam int unsigned COLLAR_W = 8;
  localparam int unsigned MAX_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned DATA_W = 144;
  localparam int unsigned SPARE_ROWS = 4;
  localparam int unsigned SPARE_COLS = 4;
  localparam int unsigned SPARE_W = 2;
  localparam int unsigned SPARE_CNT_W = 3;
  localparam int unsigned MEM_DW = DATA_W + SPARE_COLS;
  localparam int unsigned ADDR_W = 14;
  localparam int unsigned ROW_W = 14;
  localparam int unsigned ROWS_W = 15;
  localparam int unsigned MUX_W = 4;
  localparam int unsigned MUX_LOG_W = 3;
  localparam int unsigned IO_W = 8;
  localparam int unsigned WIDTH_W = 8;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned HIST_DEPTH = 64;
  localparam int unsigned NUM_ELEMS = 16;
  localparam int unsigned ELEM_W = 4;
  localparam int unsigned MAX_OPS = 8;
  localparam int unsigned OP_W = 3;
  localparam int unsigned LOOP_W = 8;
  localparam int unsigned PAUSE_W = 32;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned BUDGET_W = 12;
  localparam int unsigned NUM_CHAINS = 4;
  localparam int unsigned CHAIN_W = 2;
  localparam int unsigned DIST_W = 3;
  localparam int unsigned MAX_DIST = 6;
  localparam int unsigned STORE_DEPTH = 32;
  localparam int unsigned STORE_W = 5;
  localparam int unsigned VER_W = 8;
  localparam int unsigned STATUS_W = 4;
  localparam int unsigned REG_AW = 12;
  localparam int unsigned REPAIR_ROUNDS = 3;
  localparam int unsigned CHAIN_HDR_W = 32;
  localparam logic [31:0] CHAIN_HEADER = 32'h484D_4200;
  localparam logic [31:0] HMB_ID = 32'h484D_4210;
  localparam logic [31:0] TAP_IDCODE = 32'h1484_D001;
  localparam int unsigned FLOG_DEPTH = 128;
  localparam int unsigned FLOG_AW = 7;
  localparam int unsigned FLOG_CNT_W = 8;
  localparam int unsigned FLOG_STOP_MAX = 96;
  localparam int unsigned FLOG_WORDS = 7;
  localparam int unsigned FUSE_CNT_W = 11;

  // ===========================================================================
  // Test bus command
  // ===========================================================================
  typedef enum logic [1:0] {
    CMD_IDLE   = 2'd0,
    CMD_SELECT = 2'd1,
    CMD_OP     = 2'd2,
    CMD_END    = 2'd3
  } cmd_kind_e;

  typedef enum logic [1:0] {
    BG_SOLID      = 2'd0,
    BG_CHECKER    = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COL_STRIPE = 2'd3
  } bg_e;

  typedef struct packed {
    cmd_kind_e         kind;
    logic              write;
    logic              data;
    bg_e               bg;
    logic              row_par;
    logic              col_par;
    logic [ADDR_W-1:0] addr;
    logic [TAG_W-1:0]  tag;
  } cmd_t;

  localparam int unsigned CMD_BITS = $bits(cmd_t);

  // ===========================================================================
  // Fail return word
  // ===========================================================================
  typedef struct packed {
    logic                valid;
    logic                last;
    logic [COLLAR_W-1:0] collar;
    logic [TAG_W-1:0]    tag;
    logic [DATA_W-1:0]   bits;
  } fail_t;

  // ===========================================================================
  // Operation history entry and attributed fail
  // ===========================================================================
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [MUX_W-1:0]  col;
    logic [ELEM_W-1:0] elem;
    logic [OP_W-1:0]   op;
    logic [LOOP_W-1:0] loop;
  } hist_t;

  typedef struct packed {
    logic              valid;
    logic              last;
    hist_t             where;
    logic [DATA_W-1:0] bits;
  } afail_t;

  // ===========================================================================
  // Microcode element
  // ===========================================================================
  typedef struct packed {
    logic [7:0]        reserved2;
    logic [7:0]        loop_count;
    logic [4:0]        reserved1;
    logic [ELEM_W-1:0] loop_to;
    logic              loop_en;
    logic              pause;
    logic              last;
    bg_e               bg;
    logic              col_fast;
    logic              down;
  } uc_ctrl_t;

  typedef struct packed {
    logic [12:0]        reserved0;
    logic [OP_W-1:0]    last_op;
    logic [MAX_OPS-1:0] data;
    logic [MAX_OPS-1:0] write;
  } uc_ops_t;

  typedef struct packed {
    uc_ctrl_t    ctrl;
    logic [31:0] ops;
  } uc_elem_t;

  // ===========================================================================
  // Memory descriptor
  // ===========================================================================
  typedef struct packed {
    logic [ROWS_W-1:0]      rows;
    logic [MUX_LOG_W-1:0]   mux_log2;
    logic [WIDTH_W-1:0]     width;
    logic [1:0]             read_lat;
    logic [DIST_W-1:0]      distance;
    logic [SPARE_CNT_W-1:0] spare_rows;
    logic [SPARE_CNT_W-1:0] spare_cols;
    logic [ROW_W-1:0]       row_mask;
    logic [MUX_W-1:0]       col_mask;
    logic                   row_twist;
    logic [WEIGHT_W-1:0]    weight;
    logic [CHAIN_W-1:0]     chain;
    logic [3:0]             row_bits;
    logic [3:0]             io_bits;
    logic [6:0]             img_len;
  } desc_t;

  // Descriptor fields that shape a collar. Collars with equal values share
  // one module, so no field that differs per collar belongs here.
  typedef struct packed {
    logic [MUX_LOG_W-1:0]   mux_log2;
    logic [WIDTH_W-1:0]     width;
    logic [1:0]             read_lat;
    logic [SPARE_CNT_W-1:0] spare_rows;
    logic [SPARE_CNT_W-1:0] spare_cols;
    logic [3:0]             row_bits;
    logic [3:0]             io_bits;
    logic [6:0]             img_len;
  } geom_t;

  // The other descriptor fields are left behind on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic geom_t geom_of(input desc_t desc);
    geom_t geom;
    geom.mux_log2   = desc.mux_log2;
    geom.width      = desc.width;
    geom.read_lat   = desc.read_lat;
    geom.spare_rows = desc.spare_rows;
    geom.spare_cols = desc.spare_cols;
    geom.row_bits   = desc.row_bits;
    geom.io_bits    = desc.io_bits;
    geom.img_len    = desc.img_len;
    return geom;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Repair register file word
  // ===========================================================================
  typedef struct packed {
    logic             valid;
    logic             fused;
    logic             fresh;
    logic [ROW_W-1:0] addr;
  } spare_t;

  typedef struct packed {
    spare_t [SPARE_COLS-1:0] col;
    spare_t [SPARE_ROWS-1:0] row;
  } rrf_word_t;

  localparam int unsigned RRF_W = $bits(rrf_word_t);

  // spares used by one word, kept beside the file
  typedef struct packed {
    logic [SPARE_CNT_W-1:0] rows;
    logic [SPARE_CNT_W-1:0] cols;
  } spare_use_t;

  // Spares of one kind are used in index order, so a free field below the
  // highest valid one counts as used. Fields at or above the memory's own
  // spare counts are ignored.
  function automatic spare_use_t spare_use_of(input rrf_word_t word,
                                              input logic [SPARE_CNT_W-1:0] spare_rows,
                                              input logic [SPARE_CNT_W-1:0] spare_cols);
    spare_use_of = '0;
    for (int spare = 0; spare < SPARE_ROWS; spare++) begin
      if (word.row[spare].valid && (SPARE_CNT_W'(spare) < spare_rows)) begin
        spare_use_of.rows = SPARE_CNT_W'(spare + 1);
      end
    end
    for (int spare = 0; spare < SPARE_COLS; spare++) begin
      if (word.col[spare].valid && (SPARE_CNT_W'(spare) < spare_cols)) begin
        spare_use_of.cols = SPARE_CNT_W'(spare + 1);
      end
    end
  endfunction

  // ===========================================================================
  // Fuse record
  // ===========================================================================
  typedef struct packed {
    logic                programmed;
    logic [COLLAR_W-1:0] collar;
    logic                kind;
    logic [SPARE_W-1:0]  index;
    logic [ROW_W-1:0]    addr;
    logic                zero;
    logic [4:0]          check;
  } fuse_rec_t;

  // ===========================================================================
  // Fail log entry
  // ===========================================================================
  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    hist_t               where;
    logic [DATA_W-1:0]   bits;
  } flog_entry_t;

  // ===========================================================================
  // Fault state handed from RA1 to RA2
  // ===========================================================================
  typedef struct packed {
    logic             valid;
    logic             single;
    logic [ROW_W-1:0] row;
    logic [IO_W-1:0]  col;
  } cell_t;

  typedef struct packed {
    logic [VER_W-1:0]                 version;
    logic                             final_state;
    logic                             irreparable;
    logic [COLLAR_W-1:0]              mem;
    logic [SPARE_CNT_W-1:0]           rows_left;
    logic [SPARE_CNT_W-1:0]           cols_left;
    logic [SPARE_ROWS-1:0]            must_row_valid;
    logic [SPARE_ROWS-1:0][ROW_W-1:0] must_row;
    logic [SPARE_COLS-1:0]            must_col_valid;
    logic [SPARE_COLS-1:0][IO_W-1:0]  must_col;
    cell_t [STORE_DEPTH-1:0]          cells;
  } fault_state_t;

  typedef struct packed {
    logic                             irreparable;
    logic [SPARE_ROWS-1:0]            row_valid;
    logic [SPARE_ROWS-1:0][ROW_W-1:0] row;
    logic [SPARE_COLS-1:0]            col_valid;
    logic [SPARE_COLS-1:0][IO_W-1:0]  col;
  } repair_t;

  // ===========================================================================
  // Commands, run modes and memory status
  // ===========================================================================
  typedef enum logic [3:0] {
    OPC_NONE       = 4'd0,
    OPC_TEST       = 4'd1,
    OPC_REPAIR     = 4'd2,
    OPC_DIAG       = 4'd3,
    OPC_LOAD       = 4'd4,
    OPC_FUSE_SENSE = 4'd5,
    OPC_FUSE_PROG  = 4'd6,
    OPC_RESUME     = 4'd7,
    OPC_ABORT      = 4'd8
  } opcode_e;

  typedef enum logic [1:0] {
    MODE_TEST   = 2'd0,
    MODE_REPAIR = 2'd1,
    MODE_RETEST = 2'd2,
    MODE_DIAG   = 2'd3
  } run_mode_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_NOT_TESTED  = 4'd0,
    ST_TESTING     = 4'd1,
    ST_PASS        = 4'd2,
    ST_FAIL        = 4'd3,
    ST_REPAIRED    = 4'd4,
    ST_IRREPARABLE = 4'd5,
    ST_SKIPPED     = 4'd6
  } mem_status_e;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [REG_AW-1:0] REG_ID = 12'h000;
  localparam logic [REG_AW-1:0] REG_CONFIG = 12'h004;
  localparam logic [REG_AW-1:0] REG_CMD = 12'h008;
  localparam logic [REG_AW-1:0] REG_CTRL = 12'h00C;
  localparam logic [REG_AW-1:0] REG_STATUS = 12'h010;
  localparam logic [REG_AW-1:0] REG_ERROR = 12'h014;
  localparam logic [REG_AW-1:0] REG_IRQ = 12'h018;
  localparam logic [REG_AW-1:0] REG_BUDGET = 12'h01C;
  localparam logic [REG_AW-1:0] REG_CNT_PASS = 12'h020;
  localparam logic [REG_AW-1:0] REG_CNT_FAIL = 12'h024;
  localparam logic [REG_AW-1:0] REG_CNT_REPAIR = 12'h028;
  localparam logic [REG_AW-1:0] REG_CNT_IRREP = 12'h02C;
  localparam logic [REG_AW-1:0] REG_CNT_TAGERR = 12'h030;
  localparam logic [REG_AW-1:0] REG_RUN_CYCLES = 12'h034;
  localparam logic [REG_AW-1:0] REG_ENABLE0 = 12'h040;
  localparam logic [REG_AW-1:0] REG_MEM_STATUS0 = 12'h080;
  localparam logic [REG_AW-1:0] REG_UCODE0 = 12'h100;
  localparam logic [REG_AW-1:0] REG_RRF_ADDR = 12'h180;
  localparam logic [REG_AW-1:0] REG_RRF_CMD = 12'h184;
  localparam logic [REG_AW-1:0] REG_RRF_DATA0 = 12'h190;
  localparam logic [REG_AW-1:0] REG_RRF_FLAGS = 12'h1A0;
  localparam logic [REG_AW-1:0] REG_FLOG_CTRL = 12'h1B0;
  localparam logic [REG_AW-1:0] REG_FLOG_STATUS = 12'h1B4;
  localparam logic [REG_AW-1:0] REG_FLOG_PTR = 12'h1B8;
  localparam logic [REG_AW-1:0] REG_FLOG_DATA0 = 12'h1C0;
  localparam logic [REG_AW-1:0] REG_FUSE_STATUS = 12'h1E0;

  // TAP instructions
  localparam int unsigned TAP_IR_W = 4;
  localparam logic [TAP_IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [TAP_IR_W-1:0] IR_REG_ACCESS = 4'h4;
  localparam logic [TAP_IR_W-1:0] IR_BYPASS = 4'hF;
  localparam int unsigned TAP_REG_DR_W = 46;

  // CTRL fields
  localparam int unsigned CTRL_ABORT_STOP = 0;
  localparam int unsigned CTRL_IRQ_EN = 1;

  // STATUS fields
  localparam int unsigned STAT_BUSY = 0;
  localparam int unsigned STAT_STOPPED = 1;
  localparam int unsigned STAT_REPAIR_DONE = 2;
  localparam int unsigned STAT_LOAD_ERROR = 3;
  localparam int unsigned STAT_RRF_READY = 4;

  // ERROR fields (write one to clear)
  localparam int unsigned ERR_CMD = 0;
  localparam int unsigned ERR_WEIGHT = 1;
  localparam int unsigned ERR_TAG = 2;
  localparam int unsigned ERR_LOAD = 3;
  localparam int unsigned ERR_FUSE = 4;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Zeros among record bits 31:6, counted in groups of seven and summed as a
  // tree to keep the adder depth low.
  function automatic logic [4:0] fuse_check(input logic [25:0] body);
    logic [3:0][2:0] group;
    group = '0;
    for (int g = 0; g < 4; g++) begin
      for (int b = 7 * g; b < 7 * g + 7 && b < 26; b++) begin
        group[g] = group[g] + 3'(!body[b]);
      end
    end
    fuse_check = (5'(group[0]) + 5'(group[1])) + (5'(group[2]) + 5'(group[3]));
  endfunction

  function automatic logic [31:0] crc32_bit(input logic [31:0] crc, input logic bit_in);
    logic feedback;
    feedback  = crc[0] ^ bit_in;
    crc32_bit = (crc >> 1) ^ (feedback ? 32'hEDB8_8320 : 32'h0000_0000);
  endfunction

endpackage
