// Crossbar from the stage 4 input flits to the output registers.
module sr_crossbar
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,  // assertions only
    input logic rst_ni, // assertions only

    input  sr_flit_t     [NumPorts-1:0] in_flit_i,
    input  sr_xbar_sel_t [NumPorts-1:0] sel_i,
    output sr_flit_t     [NumPorts-1:0] out_flit_o
);

  // Each output is an AND-OR mux over a one-hot decode of its select
  logic [NumPorts-1:0][NumPorts-1:0] pick;

  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned i = 0; i < NumPorts; i++) begin
        pick[o][i] = sel_i[o].valid && (sel_i[o].in_port == sr_port_t'(i));
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      out_flit_o[o] = '0;
      for (int unsigned i = 0; i < NumPorts; i++) begin
        out_flit_o[o] |= in_flit_i[i] & {$bits(sr_flit_t) {pick[o][i]}};
      end
      if (sel_i[o].valid) out_flit_o[o].vc = sel_i[o].vc;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar o = 0; o < NumPorts; o++) begin : g_select_check
    SelectNamesInput :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sel_i[o].valid |-> int'(sel_i[o].in_port) < NumPorts);
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_reader_check
    logic [NumPorts-1:0] readers;

    for (genvar o = 0; o < NumPorts; o++) begin : g_reader
      assign readers[o] = pick[o][i];
    end

    OneReaderPerInput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(readers) <= 1);
  end
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_assertion_inputs;
  assign unused_assertion_inputs = clk_i ^ rst_ni;
`endif

endmodule
