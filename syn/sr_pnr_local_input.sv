// Local input of the 3D build as a layout top.
module sr_pnr_local_input
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t                        node_i,
    input sr_coords_t                        extent_i,
    input sr_sb_word_t                       own_word_i,
    input sr_sb_word_t     [NumNetPorts-1:0] neighbor_word_i,
    input logic            [   NumPorts-1:0] port_up_i,
    input sr_epoch_state_t                   epoch_i,

    input logic [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,

    input logic inject_enable_i,
    input logic ordered_hold_i,

    input  logic           [NumClasses-1:0] inject_valid_i,
    output logic           [NumClasses-1:0] inject_ready_o,
    input  sr_local_flit_t [NumClasses-1:0] inject_flit_i,

    output sr_va_req_t   [NumVcs-1:0] va_req_o,
    input  sr_va_grant_t [NumVcs-1:0] va_grant_i,
    output sr_sa_req_t   [NumVcs-1:0] sa_req_o,
    input  sr_st_grant_t              st_grant_i,
    output sr_flit_t                  st_flit_o,

    output logic           [NumVcs-1:0] drain_o,
    output logic                        empty_o,
    output sr_record_req_t              record_o,
    input  logic                        record_ready_i
);

  sr_local_input #(
      .Cfg(Cfg)
  ) u_local_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .extent_i       (extent_i),
      .own_word_i     (own_word_i),
      .neighbor_word_i(neighbor_word_i),
      .port_up_i      (port_up_i),
      .epoch_i        (epoch_i),
      .ovc_free_i     (ovc_free_i),
      .ovc_credit_i   (ovc_credit_i),
      .inject_enable_i(inject_enable_i),
      .ordered_hold_i (ordered_hold_i),
      .inject_valid_i (inject_valid_i),
      .inject_ready_o (inject_ready_o),
      .inject_flit_i  (inject_flit_i),
      .va_req_o       (va_req_o),
      .va_grant_i     (va_grant_i),
      .sa_req_o       (sa_req_o),
      .st_grant_i     (st_grant_i),
      .st_flit_o      (st_flit_o),
      .drain_o        (drain_o),
      .empty_o        (empty_o),
      .record_o       (record_o),
      .record_ready_i (record_ready_i)
  );

endmodule
