// =============================================================================
// hmb_uc_if.sv : microcode store register port
// =============================================================================

interface hmb_uc_if;
  import hmb_pkg::*;

  logic              we;
  logic [ELEM_W-1:0] elem;
  logic              word;
  logic [      31:0] wdata;
  logic [       3:0] strb;
  logic [      31:0] rdata;
  logic              ready;
  logic              ready_next;
  logic              program_ok;

  modport csr(
      output we,
      output elem,
      output word,
      output wdata,
      output strb,
      input rdata,
      input ready,
      input ready_next,
      input program_ok
  );

  modport seq(
      input we,
      input elem,
      input word,
      input wdata,
      input strb,
      output rdata,
      output ready,
      output ready_next,
      output program_ok
  );
endinterface
