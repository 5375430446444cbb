// Network output port of the 3D build as a layout top, placed as port 1.
module sr_pnr_output_port
  import sr_pkg::*;
#(
    localparam sr_cfg_t  Cfg       = SrCfg3d,
    localparam sr_port_t PortIndex = sr_port_t'(1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       link_up_i,
    input  sr_credit_t credit_i,
    output sr_flit_t   flit_o,

    input  sr_flit_t                  xbar_flit_i,
    input  sr_xbar_sel_t              sel_i,
    input  logic         [NumVcs-1:0] alloc_i,
    output logic         [NumVcs-1:0] ovc_free_o,
    output logic         [NumVcs-1:0] ovc_credit_o,

    output sr_record_req_t record_o,
    input  logic           record_ready_i,

    output logic toward_o
);

  sr_output_port #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex),
      .flit_t   (sr_flit_t),
      .credit_t (sr_credit_t)
  ) u_output_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_up_i     (link_up_i),
      .credit_i      (credit_i),
      .flit_o        (flit_o),
      .xbar_flit_i   (xbar_flit_i),
      .sel_i         (sel_i),
      .alloc_i       (alloc_i),
      .ovc_free_o    (ovc_free_o),
      .ovc_credit_o  (ovc_credit_o),
      .record_o      (record_o),
      .record_ready_i(record_ready_i),
      .toward_o      (toward_o)
  );

endmodule
