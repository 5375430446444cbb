// Crossbar from the stage 4 input flits to the output registers.
module sr_crossbar
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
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

  // The crossbar has no clock, so it checks with immediate assertions
`ifndef SYNTHESIS
  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      if (sel_i[o].valid) begin
        assert (int'(sel_i[o].in_port) < NumPorts)
        else $error("crossbar select of output %0d names no input", o);
      end
    end
    for (int unsigned i = 0; i < NumPorts; i++) begin
      logic [NumPorts-1:0] readers;
      for (int unsigned o = 0; o < NumPorts; o++) readers[o] = pick[o][i];
      assert ($countones(readers) <= 1)
      else $error("input %0d selected by more than one output", i);
    end
  end
`endif

endmodule
