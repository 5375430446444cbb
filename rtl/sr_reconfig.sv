// Epoch sequencing, drain tracking, node removal and the fault record queue.
module sr_reconfig
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t                   extent_i,
    input logic       [NumNetPorts-1:0] link_up_i,

    // Label engine
    output sr_epoch_state_t epoch_o,
    output logic            start_o,
    output logic            run_o,
    input  logic            newer_valid_i,
    input  sr_epoch_t       newer_epoch_i,
    input  logic            stable_i,
    input  logic [MaxSubnets-1:0][1:0] label_i,

    // Ports
    input  logic           [NumPorts-1:0][NumVcs-1:0] drain_i,
    input  logic           [NumPorts-1:0]             empty_i,
    input  sr_record_req_t [NumPorts-1:0]             in_record_i,
    output logic           [NumPorts-1:0]             in_record_ready_o,
    input  sr_record_req_t [NumNetPorts-1:0]          out_record_i,
    output logic           [NumNetPorts-1:0]          out_record_ready_o,

    // Local port
    output logic inject_enable_o,
    output logic ordered_hold_o,
    output logic epoch_change_o,

    // Registers
    input  sr_ctrl_cmd_t    cmd_i,
    output sr_ctrl_status_t status_o
);

  assign epoch_o            = '0;
  assign start_o            = 1'b0;
  assign run_o              = 1'b0;
  assign in_record_ready_o  = '1;
  assign out_record_ready_o = '1;
  assign inject_enable_o    = 1'b1;
  assign ordered_hold_o     = 1'b0;
  assign epoch_change_o     = 1'b0;

  always_comb begin
    status_o       = '0;
    status_o.label = label_i;
  end

  logic unused_inputs;
  assign unused_inputs = ^{extent_i, link_up_i, newer_valid_i, newer_epoch_i, stable_i, drain_i,
                           empty_i, in_record_i, out_record_i, cmd_i};

endmodule
