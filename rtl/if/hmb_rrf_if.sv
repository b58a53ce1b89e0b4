// =============================================================================
// hmb_rrf_if.sv : one requester port of the repair register file
// =============================================================================

interface hmb_rrf_if;
  import hmb_pkg::*;

  logic                     req;
  logic                     we;
  logic      [COLLAR_W-1:0] addr;
  rrf_word_t                wdata;
  logic                     gnt;
  logic                     rvalid;
  rrf_word_t                rdata;

  modport req_port(
      output req,
      output we,
      output addr,
      output wdata,
      input gnt,
      input rvalid,
      input rdata
  );

  modport rrf(
      input req,
      input we,
      input addr,
      input wdata,
      output gnt,
      output rvalid,
      output rdata
  );
endinterface
