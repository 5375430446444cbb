// VC allocator of the 3D build as a layout top.
module sr_pnr_vc_alloc
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_va_req_t   [NumPorts-1:0][NumVcs-1:0] req_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    output sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] grant_o,
    output sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] win_o,
    output logic         [NumPorts-1:0][NumVcs-1:0] alloc_o
);

  sr_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req_i),
      .ovc_free_i(ovc_free_i),
      .grant_o   (grant_o),
      .win_o     (win_o),
      .alloc_o   (alloc_o)
  );

endmodule
