// Local output of the 3D build as a layout top.
module sr_pnr_local_output
  import sr_pkg::*;
#(
    localparam sr_cfg_t Cfg = SrCfg3d
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_flit_t                  xbar_flit_i,
    input  sr_xbar_sel_t              sel_i,
    input  logic         [NumVcs-1:0] alloc_i,
    output logic         [NumVcs-1:0] ovc_free_o,
    output logic         [NumVcs-1:0] ovc_credit_o,

    output logic           [NumClasses-1:0] eject_valid_o,
    input  logic           [NumClasses-1:0] eject_ready_i,
    output sr_local_flit_t [NumClasses-1:0] eject_flit_o
);

  sr_local_output #(
      .Cfg(Cfg)
  ) u_local_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .xbar_flit_i  (xbar_flit_i),
      .sel_i        (sel_i),
      .alloc_i      (alloc_i),
      .ovc_free_o   (ovc_free_o),
      .ovc_credit_o (ovc_credit_o),
      .eject_valid_o(eject_valid_o),
      .eject_ready_i(eject_ready_i),
      .eject_flit_o (eject_flit_o)
  );

endmodule
