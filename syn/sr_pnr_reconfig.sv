// Reconfiguration controller of the 3D build as a layout top.
module sr_pnr_reconfig
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t                   extent_i,
    input logic       [NumNetPorts-1:0] link_up_i,

    output sr_epoch_state_t                           epoch_o,
    output logic                                      start_o,
    output logic                                      run_o,
    input  logic                                      newer_valid_i,
    input  sr_epoch_t                                 newer_epoch_i,
    input  logic                                      stable_i,
    input  logic                                      run_hold_i,
    input  logic            [StabilityWidth-1:0]      settled_i,
    input  logic                                      peers_clear_i,
    input  logic            [    MaxSubnets-1:0][1:0] label_i,

    input  logic           [   NumPorts-1:0][NumVcs-1:0] drain_i,
    input  logic           [   NumPorts-1:0]             empty_i,
    input  logic           [NumNetPorts-1:0]             toward_i,
    input  logic                                         eject_empty_i,
    input  sr_record_req_t [   NumPorts-1:0]             in_record_i,
    output logic           [   NumPorts-1:0]             in_record_ready_o,
    input  sr_record_req_t [NumNetPorts-1:0]             out_record_i,
    output logic           [NumNetPorts-1:0]             out_record_ready_o,

    output logic inject_enable_o,
    output logic ordered_hold_o,
    output logic epoch_change_o,

    input  sr_ctrl_cmd_t    cmd_i,
    output sr_ctrl_status_t status_o
);

  sr_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .extent_i          (extent_i),
      .link_up_i         (link_up_i),
      .epoch_o           (epoch_o),
      .start_o           (start_o),
      .run_o             (run_o),
      .newer_valid_i     (newer_valid_i),
      .newer_epoch_i     (newer_epoch_i),
      .stable_i          (stable_i),
      .run_hold_i        (run_hold_i),
      .settled_i         (settled_i),
      .peers_clear_i     (peers_clear_i),
      .label_i           (label_i),
      .drain_i           (drain_i),
      .empty_i           (empty_i),
      .toward_i          (toward_i),
      .eject_empty_i     (eject_empty_i),
      .in_record_i       (in_record_i),
      .in_record_ready_o (in_record_ready_o),
      .out_record_i      (out_record_i),
      .out_record_ready_o(out_record_ready_o),
      .inject_enable_o   (inject_enable_o),
      .ordered_hold_o    (ordered_hold_o),
      .epoch_change_o    (epoch_change_o),
      .cmd_i             (cmd_i),
      .status_o          (status_o)
  );

endmodule
