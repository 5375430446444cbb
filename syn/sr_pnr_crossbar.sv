// Crossbar of the 3D build as a layout top.
module sr_pnr_crossbar
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_flit_t     [NumPorts-1:0] in_flit_i,
    input  sr_xbar_sel_t [NumPorts-1:0] sel_i,
    output sr_flit_t     [NumPorts-1:0] out_flit_o
);

  sr_crossbar #(
      .Cfg(Cfg)
  ) u_crossbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_flit_i (in_flit_i),
      .sel_i     (sel_i),
      .out_flit_o(out_flit_o)
  );

endmodule
