// =============================================================================
// generic_mux.v : Yosys mux cell as AND-OR gates for the generic netlist
// =============================================================================

(* techmap_celltype = "$_MUX_" *)
module generic_mux (
    input  A,
    input  B,
    input  S,
    output Y
);

  assign Y = (S & B) | (~S & A);

endmodule
