// =============================================================================
// hmb_collar_bus_tb.sv : test bus with every collar of the build
// =============================================================================

module hmb_collar_bus_tb
  import hmb_pkg::*;
  import hmb_build_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [  NUM_SLOTS-1:0][     CMD_BITS-1:0] lane_cmd,
    output logic [  NUM_SLOTS-1:0][$bits(fail_t)-1:0] lane_fail,
    output logic [NUM_COLLARS-1:0]                    mem_req,
    output logic [NUM_COLLARS-1:0]                    mem_we,
    output logic [NUM_COLLARS-1:0][      PORT_AW-1:0] mem_addr,
    input  logic [NUM_COLLARS-1:0][     PORT_MDW-1:0] mem_rdata,
    output logic [NUM_COLLARS-1:0]                    func_busy
);

  hmb_tbus_if #(.NUM_SLOTS(NUM_SLOTS)) lanes ();
  hmb_collar_bus_if #(.NUM_COLLARS(NUM_COLLARS)) hops ();

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_lane
    assign lanes.cmd[s] = cmd_t'(lane_cmd[s]);
    assign lane_fail[s] = lanes.fail[s];
  end

  hmb_tbus u_tbus (
      .clk  (clk),
      .rst_n(rst_n),
      .lanes(lanes.bus),
      .hops (hops.bus)
  );

  for (genvar c = 0; c < NUM_COLLARS; c++) begin : g_collar
    hmb_collar_if cbus ();

    logic [ PORT_DW-1:0] func_rdata;
    logic                mem_spare_row_en;
    logic [ SPARE_W-1:0] mem_spare_row;
    logic [PORT_MDW-1:0] mem_wdata;
    logic [PORT_MDW-1:0] mem_wmask;

    assign cbus.cmd         = hops.cmd[c];
    assign hops.fail[c]     = cbus.fail;
    assign cbus.chain_shift = 1'b0;
    assign cbus.chain_si    = 1'b0;
    assign cbus.repair_done = 1'b1;

    hmb_collar #(
        .GEOM(geom_of(desc_of(COLLAR_W'(c))))
    ) u_collar (
        .clk             (clk),
        .rst_n           (rst_n),
        .collar_id       (COLLAR_W'(c)),
        .bus             (cbus.collar),
        .func_req        (1'b0),
        .func_we         (1'b0),
        .func_addr       ('0),
        .func_wdata      ('0),
        .func_wmask      ('0),
        .func_rdata      (func_rdata),
        .func_busy       (func_busy[c]),
        .mem_req         (mem_req[c]),
        .mem_we          (mem_we[c]),
        .mem_addr        (mem_addr[c]),
        .mem_spare_row_en(mem_spare_row_en),
        .mem_spare_row   (mem_spare_row),
        .mem_wdata       (mem_wdata),
        .mem_wmask       (mem_wmask),
        .mem_rdata       (mem_rdata[c])
    );
  end

endmodule
