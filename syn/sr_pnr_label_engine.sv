// Label engine of the 3D build as a layout top.
module sr_pnr_label_engine
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic         [NumNetPorts-1:0] link_up_i,
    input  sr_sideband_t [NumNetPorts-1:0] sideband_i,
    output sr_sideband_t [NumNetPorts-1:0] sideband_o,

    input logic [NumNetPorts-1:0] override_i,
    input logic                   removal_i,
    input logic [NumNetPorts-1:0] toward_i,

    input  sr_epoch_state_t                      epoch_i,
    input  logic                                 start_i,
    input  logic                                 run_i,
    output logic                                 newer_valid_o,
    output sr_epoch_t                            newer_epoch_o,
    output logic                                 stable_o,
    output logic                                 run_hold_o,
    output logic            [StabilityWidth-1:0] settled_o,
    output logic                                 peers_clear_o,

    output sr_sb_word_t                        own_word_o,
    output sr_sb_word_t [NumNetPorts-1:0]      neighbor_word_o,
    output logic        [  NumNetPorts:0]      port_up_o,
    output logic        [ MaxSubnets-1:0][1:0] label_o
);

  sr_label_engine #(
      .Cfg(Cfg)
  ) u_label_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .extent_i       (extent_i),
      .link_up_i      (link_up_i),
      .sideband_i     (sideband_i),
      .sideband_o     (sideband_o),
      .override_i     (override_i),
      .removal_i      (removal_i),
      .toward_i       (toward_i),
      .epoch_i        (epoch_i),
      .start_i        (start_i),
      .run_i          (run_i),
      .newer_valid_o  (newer_valid_o),
      .newer_epoch_o  (newer_epoch_o),
      .stable_o       (stable_o),
      .run_hold_o     (run_hold_o),
      .settled_o      (settled_o),
      .peers_clear_o  (peers_clear_o),
      .own_word_o     (own_word_o),
      .neighbor_word_o(neighbor_word_o),
      .port_up_o      (port_up_o),
      .label_o        (label_o)
  );

endmodule
