// =============================================================================
// hmb_reg_if.sv : internal register bus
// =============================================================================

interface hmb_reg_if;
  import hmb_pkg::*;

  logic              req;
  logic              write;
  logic [REG_AW-1:0] addr;
  logic [      31:0] wdata;
  logic [       3:0] wstrb;
  logic              ack;
  logic [      31:0] rdata;
  logic              err;

  modport master(
      output req,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input ack,
      input rdata,
      input err
  );

  modport slave(
      input req,
      input write,
      input addr,
      input wdata,
      input wstrb,
      output ack,
      output rdata,
      output err
  );
endinterface
