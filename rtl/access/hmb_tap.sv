// =============================================================================
// hmb_tap.sv : IEEE 1149.1 TAP with register access
// =============================================================================

module hmb_tap
  import hmb_pkg::*;
  import hmb_tap_pkg::*;
(
    // clk side
    input logic clk,
    input logic rst_n,

    hmb_reg_if.master regs,

    // TAP
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en
);

  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_REG_ACCESS
  } dr_sel_e;

  // ===========================================================================
  // Reset and controller
  // ===========================================================================
  // trst_n clears the TAP at once, with or without tck, and its release is
  // synchronized to tck.
  logic       tap_rst_n;
  tap_state_e state;

  hmb_sync #(
      .ASYNC_RESET(1'b1)
  ) u_trst_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (1'b1),
      .q    (tap_rst_n)
  );

  hmb_tap_fsm u_fsm (
      .tck  (tck),
      .rst_n(tap_rst_n),
      .tms  (tms),
      .state(state)
  );

  // ===========================================================================
  // Instruction register
  // ===========================================================================
  logic [TAP_IR_W-1:0] ir_shift_q;
  logic [TAP_IR_W-1:0] ir_q;

  always_ff @(posedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_shift_q <= IR_CAPTURE;
      ir_q       <= IR_IDCODE;
    end else begin
      case (state)
        TAP_CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        TAP_SHIFT_IR:   ir_shift_q <= {tdi, ir_shift_q[TAP_IR_W-1:1]};
        default:        ir_shift_q <= ir_shift_q;
      endcase
      if (state == TAP_TEST_LOGIC_RESET) begin
        ir_q <= IR_IDCODE;
      end else if (state == TAP_UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end
    end
  end

  // ===========================================================================
  // Data registers
  // ===========================================================================
  // BYPASS, IDCODE and REG_ACCESS share one shift register. Each shifts in at
  // its own top bit and out at bit 0.
  dr_sel_e                    dr_sel;
  logic    [TAP_REG_DR_W-1:0] dr_shift_q;
  logic    [TAP_REG_DR_W-1:0] reg_capture;
  logic                       pending;
  logic    [      WORD_W-1:0] result_rdata;
  logic                       result_err;

  always_comb begin
    case (ir_q)
      IR_IDCODE:     dr_sel = DR_IDCODE;
      IR_REG_ACCESS: dr_sel = DR_REG_ACCESS;
      default:       dr_sel = DR_BYPASS;
    endcase
  end

  always_comb begin
    reg_capture                  = '0;
    reg_capture[RA_DATA+:WORD_W] = result_rdata;
    reg_capture[RA_READY]        = ~pending;
    reg_capture[RA_ERROR]        = result_err;
  end

  // Capture-DR always comes before Shift-DR and Update-DR, so the shift
  // register needs no reset.
  always_ff @(posedge tck) begin
    if (state == TAP_CAPTURE_DR) begin
      case (dr_sel)
        DR_IDCODE:     dr_shift_q[IDCODE_W-1:0] <= TAP_IDCODE;
        DR_REG_ACCESS: dr_shift_q <= reg_capture;
        default:       dr_shift_q[0] <= 1'b0;
      endcase
    end else if (state == TAP_SHIFT_DR) begin
      case (dr_sel)
        DR_IDCODE:     dr_shift_q[IDCODE_W-1:0] <= {tdi, dr_shift_q[IDCODE_W-1:1]};
        DR_REG_ACCESS: dr_shift_q <= {tdi, dr_shift_q[TAP_REG_DR_W-1:1]};
        default:       dr_shift_q[0] <= tdi;
      endcase
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  logic start;
  logic cancel;

  assign start = (state == TAP_UPDATE_DR) & (dr_sel == DR_REG_ACCESS)
      & dr_shift_q[RA_START] & ~pending;
  assign cancel = state == TAP_TEST_LOGIC_RESET;

  hmb_tap_cdc u_cdc (
      .tck         (tck),
      .tap_rst_n   (tap_rst_n),
      .cancel      (cancel),
      .start       (start),
      .start_write (dr_shift_q[RA_WRITE]),
      .start_addr  (dr_shift_q[RA_ADDR+:REG_AW]),
      .start_wdata (dr_shift_q[RA_DATA+:WORD_W]),
      .pending     (pending),
      .result_rdata(result_rdata),
      .result_err  (result_err),
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs)
  );

  // ===========================================================================
  // Test data out
  // ===========================================================================
  // TDO and its enable change on the falling edge of tck. TDO itself is not
  // reset, so trst_n drops only the enable and TDO never moves outside a
  // falling edge.
  logic shifting;

  assign shifting = (state == TAP_SHIFT_IR) | (state == TAP_SHIFT_DR);

  always_ff @(negedge tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_en <= 1'b0;
    end else begin
      tdo_en <= shifting;
    end
  end

  always_ff @(negedge tck) begin
    if (state == TAP_SHIFT_IR) begin
      tdo <= ir_shift_q[0];
    end else if (state == TAP_SHIFT_DR) begin
      tdo <= dr_shift_q[0];
    end
  end

endmodule
