// Switch allocator of the 3D build as a layout top.
module sr_pnr_sw_alloc
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_sa_req_t   [NumPorts-1:0][NumVcs-1:0] req_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,
    input  sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] va_win_i,
    output sr_st_grant_t [NumPorts-1:0]             st_grant_o,
    output sr_xbar_sel_t [NumPorts-1:0]             xbar_sel_o
);

  sr_sw_alloc #(
      .Cfg(Cfg)
  ) u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req_i),
      .ovc_free_i  (ovc_free_i),
      .ovc_credit_i(ovc_credit_i),
      .va_win_i    (va_win_i),
      .st_grant_o  (st_grant_o),
      .xbar_sel_o  (xbar_sel_o)
  );

endmodule
