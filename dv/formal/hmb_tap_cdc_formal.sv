// =============================================================================
// hmb_tap_cdc_formal.sv : TAP crossing handshake proof harness
// =============================================================================

module hmb_tap_cdc_formal
  import hmb_pkg::*;
  import hmb_tap_pkg::*;
(
    (* gclk *) input logic global_clk,

    // clock enables and the end of the clk reset
    input logic tck_en,
    input logic clk_en,
    input logic clk_reset_hold,

    // tck side
    input logic              cancel,
    input logic              start,
    input logic              start_write,
    input logic [REG_AW-1:0] start_addr,
    input logic [WORD_W-1:0] start_wdata,

    // register file
    input logic              ack,
    input logic [WORD_W-1:0] rdata,
    input logic              err
);

  localparam int unsigned RESET_EDGES = 2;
  localparam int unsigned CANCEL_GAP = 4;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  // Both clocks toggle on the global clock under free enables. A clock
  // rises when its enable is high and it is low.
  logic tck = 1'b0;
  logic clk = 1'b0;
  logic [1:0] clk_rises = '0;
  logic [1:0] tck_rises = '0;
  logic tck_rise;
  logic clk_rise;
  logic rst_n;
  logic tap_rst_n;

  assign tck_rise = tck_en && !tck;
  assign clk_rise = clk_en && !clk;

  always_ff @(posedge global_clk) begin
    tck <= tck ^ tck_en;
    clk <= clk ^ clk_en;
    if (clk_rise && clk_rises != '1) begin
      clk_rises <= clk_rises + 1'b1;
    end
    if (tck_rise && tck_rises != '1) begin
      tck_rises <= tck_rises + 1'b1;
    end
  end

  // Both resets are held over the first rising edges of both clocks. The clk
  // reset can last longer, until clk_reset_hold first falls, so that the TAP
  // can raise a request before the clk side leaves its reset.
  logic clk_held_q = 1'b1;

  always_ff @(posedge global_clk) begin
    clk_held_q <= clk_held_q && clk_reset_hold;
  end

  assign rst_n = (clk_rises >= 2'(RESET_EDGES)) && (tck_rises >= 2'(RESET_EDGES)) && !clk_held_q;
  assign tap_rst_n = (tck_rises != '0);

  // ===========================================================================
  // Design
  // ===========================================================================
  hmb_reg_if regs ();

  logic              pending;
  logic [WORD_W-1:0] result_rdata;
  logic              result_err;

  assign regs.ack   = ack;
  assign regs.rdata = rdata;
  assign regs.err   = err;

  hmb_tap_cdc u_cdc (
      .tck         (tck),
      .tap_rst_n   (tap_rst_n),
      .cancel      (cancel),
      .start       (start),
      .start_write (start_write),
      .start_addr  (start_addr),
      .start_wdata (start_wdata),
      .pending     (pending),
      .result_rdata(result_rdata),
      .result_err  (result_err),
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs)
  );

  // ===========================================================================
  // Sampling steps
  // ===========================================================================
  // A flop samples in the global step before its clock rises, so every
  // assumption and event below is taken in that step.
  logic tck_sample;
  logic clk_sample;
  logic tck_live;
  logic clk_live;

  assign tck_sample = tck_rise;
  assign clk_sample = clk_rise;
  assign tck_live   = tck_sample && tap_rst_n;
  assign clk_live   = clk_sample && rst_n;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // No path through the TAP controller reaches Update-DR within four tck
  // edges of Test-Logic-Reset, and clk is at least as fast as tck.
  logic [2:0] since_cancel = '0;
  logic [1:0] clk_since_tck = '0;

  always_ff @(posedge global_clk) begin
    if (tck_live) begin
      since_cancel <= cancel ? '0 : (since_cancel == '1 ? since_cancel : since_cancel + 1'b1);
    end
    if (tck_rise) begin
      clk_since_tck <= '0;
    end else if (clk_rise && clk_since_tck != '1) begin
      clk_since_tck <= clk_since_tck + 1'b1;
    end
  end

  always_comb begin
    if (tck_live) begin
      assume (!(start && pending));
      assume (!(start && cancel));
      assume (!(start && since_cancel < 3'(CANCEL_GAP)));
    end
    if (tck_rise) begin
      assume (clk_since_tck != '0 || clk_rise);
    end
    if (clk_live) begin
      assume (!(ack && !regs.req));
    end
  end

  // ===========================================================================
  // Reference transfer
  // ===========================================================================
  logic start_event;
  logic cancel_event;
  logic done_event;
  logic accept_event;
  logic refuse_event;
  logic answer_event;

  assign start_event  = tck_live && start;
  assign cancel_event = tck_live && cancel;
  assign done_event   = tck_live && !cancel && !start && u_cdc.done_tck;
  assign accept_event = clk_live && u_cdc.accept;
  assign refuse_event = clk_live && u_cdc.refuse;
  assign answer_event = clk_live && regs.req && ack;

  logic              live_q = 1'b0;
  logic              own_access_q = 1'b0;
  logic              result_valid_q = 1'b0;
  logic              refused_q = 1'b0;
  logic              after_arm_q = 1'b0;
  logic [       1:0] accepts_q = '0;
  logic [       1:0] answers_q = '0;
  logic              write_q;
  logic [REG_AW-1:0] addr_q;
  logic [WORD_W-1:0] wdata_q;
  logic [WORD_W-1:0] answer_rdata_q;
  logic              answer_err_q;

  always_ff @(posedge global_clk) begin
    if (start_event) begin
      live_q         <= 1'b1;
      result_valid_q <= 1'b0;
      refused_q      <= 1'b0;
      after_arm_q    <= u_cdc.armed_q;
      accepts_q      <= '0;
      answers_q      <= '0;
      write_q        <= start_write;
      addr_q         <= start_addr;
      wdata_q        <= start_wdata;
    end else if (cancel_event) begin
      live_q         <= 1'b0;
      result_valid_q <= 1'b0;
      refused_q      <= 1'b0;
      accepts_q      <= '0;
      answers_q      <= '0;
    end else if (done_event) begin
      live_q         <= 1'b0;
      result_valid_q <= 1'b1;
    end

    // An access or refusal in flight at a start or cancel belongs to no live
    // request. A refusal answers the live request without an access.
    if (start_event || cancel_event) begin
      own_access_q <= 1'b0;
    end else if (accept_event || refuse_event) begin
      own_access_q <= live_q;
    end

    if (refuse_event && live_q && !start_event && !cancel_event) begin
      refused_q      <= 1'b1;
      answer_rdata_q <= '0;
      answer_err_q   <= 1'b1;
    end

    if (accept_event && live_q && !cancel_event && accepts_q != '1) begin
      accepts_q <= accepts_q + 1'b1;
    end

    if (answer_event && own_access_q && !start_event && !cancel_event) begin
      if (answers_q != '1) begin
        answers_q <= answers_q + 1'b1;
      end
      answer_rdata_q <= write_q ? '0 : rdata;
      answer_err_q   <= err;
    end
  end

  // ===========================================================================
  // Handshake edges
  // ===========================================================================
  logic req_prev = 1'b0;
  logic ack_prev = 1'b0;
  logic cancel_prev = 1'b0;
  logic req_now;
  logic ack_now;

  assign req_now = u_cdc.req_tck_q;
  assign ack_now = u_cdc.ack_clk_q;

  always_ff @(posedge global_clk) begin
    req_prev    <= req_now;
    ack_prev    <= ack_now;
    cancel_prev <= cancel_event;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n && tap_rst_n) begin
      // four-phase order
      p_req_rise_ack_low : assert (!(req_now && !req_prev && ack_now));
      p_ack_fall_req_low : assert (!(ack_prev && !ack_now && req_now));
      p_req_fall_after_ack : assert (!(req_prev && !req_now && !ack_now && !cancel_prev));
      p_ack_own_request : assert (!(ack_now && !ack_prev && req_now && !own_access_q));

      // each request answered once, by its own access
      p_one_access : assert (accepts_q <= 2'd1);
      p_refused_no_access : assert (!(refused_q && accepts_q != 2'd0));
      p_done_answered :
      assert (!(done_event && !(refused_q || (accepts_q == 2'd1 && answers_q == 2'd1))));
      p_done_live : assert (!(done_event && !live_q));
      p_access_fields :
      assert (!(regs.req && own_access_q && !(regs.write == write_q
          && regs.addr == addr_q && (!write_q || regs.wdata == wdata_q))));
      p_result :
      assert (!(result_valid_q && !(result_rdata == answer_rdata_q && result_err == answer_err_q)));

      // design state
      p_ack_flop : assert (ack_now == (u_cdc.state_q == 2'd2));
      p_live_is_request : assert (live_q == req_now);
      p_result_idle : assert (!(result_valid_q && live_q));
      p_answers_below_accepts : assert (answers_q <= accepts_q);
      p_own_accepted :
      assert (!(own_access_q && u_cdc.state_q != 2'd0 && !refused_q && accepts_q != 2'd1));
      p_own_bus_open : assert (!(own_access_q && u_cdc.state_q == 2'd1 && answers_q != 2'd0));
      p_own_ack_answered :
      assert (!(own_access_q && ack_now && !((refused_q || answers_q == 2'd1)
          && answer_rdata_q == u_cdc.answer_rdata_q && answer_err_q == u_cdc.answer_err_q)));
      p_live_ack_own :
      assert (!(live_q && (ack_now || u_cdc.u_ack_sync.meta || u_cdc.ack_tck)
          && !(own_access_q && ack_now)));
      p_stale_dropped :
      assert (!(live_q && !own_access_q && u_cdc.state_q == 2'd1 && !u_cdc.dropped_q));

      // only a request raised before the clk side armed is refused, and no
      // request seen in idle waits
      p_refuse_early : assert (!(refuse_event && live_q && after_arm_q));
      p_armed_sticky : assert (!(after_arm_q && !u_cdc.armed_q));
      p_req_taken :
      assert (!(clk_live && u_cdc.state_q == 2'd0 && u_cdc.settled && u_cdc.req_clk
          && !(u_cdc.accept || u_cdc.refuse)));
    end
  end

  // reachability
  always_comb begin
    c_done : cover (done_event && !write_q);
    c_cancel_in_flight : cover (cancel_event && u_cdc.state_q != 2'd0);
    c_refused_done : cover (done_event && refused_q);
  end

endmodule
