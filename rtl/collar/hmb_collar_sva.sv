// =============================================================================
// hmb_collar_sva.sv : collar protocol and latency checker
// =============================================================================

module hmb_collar_sva
  import hmb_pkg::*;
  import hmb_build_pkg::*;
#(
    parameter int unsigned READ_LAT = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input cmd_kind_e               cmd_kind,
    input logic                    cmd_write,
    input logic      [ ADDR_W-1:0] cmd_addr,
    input logic                    select_hit,
    input logic                    selected_q,
    input logic                    chain_shift,
    input logic                    repair_done,
    input logic                    func_req,
    input logic                    func_busy,
    input logic                    mem_req,
    input logic                    mem_we,
    input logic      [PORT_AW-1:0] mem_addr,
    input logic                    read_issued,
    input logic      [  TAG_W-1:0] read_tag,
    input fail_t                   fail_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The checks wait for the first reset. An initial block gives the flag its
  // start value, because a random power-up 1 would enable them before it.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= reset_seen | ~rst_n;

  default disable iff (!rst_n || !reset_seen);

  // ===========================================================================
  // Selection
  // ===========================================================================
  // a collar follows at most one lane
  a_select_once :
  assert property (select_hit |-> !selected_q);

  a_op_selected :
  assert property (cmd_kind == CMD_OP |-> selected_q);

  a_fail_selected :
  assert property (fail_q.valid || fail_q.last |-> $past(selected_q));

  // ID of the SELECT that took the collar
  logic [COLLAR_W-1:0] select_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_id_q <= '0;
    end else if (select_hit) begin
      select_id_q <= cmd_addr[COLLAR_W-1:0];
    end
  end

  a_fail_id :
  assert property (fail_q.valid || fail_q.last |-> fail_q.collar == select_id_q);

  a_end_word :
  assert property (fail_q.last |-> !fail_q.valid && fail_q.bits == '0);

  // ===========================================================================
  // Latency
  // ===========================================================================
  logic [       1:0]             write_hist_q;
  logic [       1:0][ADDR_W-1:0] addr_hist_q;
  logic [READ_LAT:0]             read_hist_q;
  logic [READ_LAT:0][ TAG_W-1:0] tag_hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_hist_q <= '0;
      addr_hist_q  <= '0;
      read_hist_q  <= '0;
      tag_hist_q   <= '0;
    end else begin
      write_hist_q <= {write_hist_q[0], cmd_write};
      addr_hist_q  <= {addr_hist_q[0], cmd_addr};
      read_hist_q  <= {read_hist_q[READ_LAT-1:0], read_issued};
      tag_hist_q   <= {tag_hist_q[READ_LAT-1:0], read_tag};
    end
  end

  a_cmd_latency :
  assert property (
    cmd_kind == CMD_OP && selected_q
    |-> ##2 mem_req && mem_we == write_hist_q[1] && mem_addr == PORT_AW'(addr_hist_q[1])
  );

  a_no_stray_req :
  assert property (selected_q && mem_req |-> $past(cmd_kind == CMD_OP, 2));

  a_fail_latency :
  assert property (fail_q.valid |-> read_hist_q[READ_LAT] && fail_q.tag == tag_hist_q[READ_LAT]);

  // ===========================================================================
  // Functional port and chain
  // ===========================================================================
  a_func_blocked :
  assert property (func_busy && !selected_q |-> !mem_req);

  a_func_pass :
  assert property (!func_busy && func_req |-> mem_req);

  a_busy_selected :
  assert property (selected_q |-> func_busy);

  a_busy_repair :
  assert property (!repair_done |-> func_busy);

  a_chain_idle :
  assert property (chain_shift |-> !repair_done);

  // The test row lookup and spare lanes read the repair register after the
  // port register, so the register must hold still while the collar is selected.
  a_chain_unselected :
  assert property (chain_shift |-> !selected_q);

endmodule

bind hmb_collar hmb_collar_sva #(
    .READ_LAT(READ_LAT)
) u_collar_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_kind   (cmd_in.kind),
    .cmd_write  (cmd_in.write),
    .cmd_addr   (cmd_in.addr),
    .select_hit (select_hit),
    .selected_q (selected_q),
    .chain_shift(bus.chain_shift),
    .repair_done(bus.repair_done),
    .func_req   (func_req),
    .func_busy  (func_busy),
    .mem_req    (mem_req),
    .mem_we     (mem_we),
    .mem_addr   (mem_addr),
    .read_issued(expect_read_q[0]),
    .read_tag   (expect_data_q[0].tag),
    .fail_q     (fail_q)
);
