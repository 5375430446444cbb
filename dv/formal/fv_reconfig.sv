// Formal harness of the reconfiguration controller with free label engine and port inputs.
module fv_reconfig
  import sr_pkg::*;
#(
    localparam sr_cfg_t     Cfg         = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t                                 extent_i,
    input logic           [NumNetPorts-1:0]           link_up_i,
    input logic                                       newer_valid_i,
    input sr_epoch_t                                  newer_epoch_i,
    input logic                                       stable_i,
    input logic                                       run_hold_i,
    input logic           [StabilityWidth-1:0]        settled_i,
    input logic                                       peers_clear_i,
    input logic           [MaxSubnets-1:0][1:0]       label_i,
    input logic           [NumPorts-1:0][NumVcs-1:0]  drain_i,
    input logic           [NumPorts-1:0]              empty_i,
    input logic           [NumNetPorts-1:0]           toward_i,
    input logic                                       eject_empty_i,
    input sr_record_req_t [NumPorts-1:0]              in_record_i,
    input sr_record_req_t [NumNetPorts-1:0]           out_record_i,
    input sr_ctrl_cmd_t                               cmd_i
);

  sr_epoch_state_t                   epoch;
  logic                              start;
  logic                              run;
  logic            [NumPorts-1:0]    in_record_ready;
  logic            [NumNetPorts-1:0] out_record_ready;
  logic                              inject_enable;
  logic                              ordered_hold;
  logic                              epoch_change;
  sr_ctrl_status_t                   status;

  sr_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .extent_i          (extent_i),
      .link_up_i         (link_up_i),
      .epoch_o           (epoch),
      .start_o           (start),
      .run_o             (run),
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
      .in_record_ready_o (in_record_ready),
      .out_record_i      (out_record_i),
      .out_record_ready_o(out_record_ready),
      .inject_enable_o   (inject_enable),
      .ordered_hold_o    (ordered_hold),
      .epoch_change_o    (epoch_change),
      .cmd_i             (cmd_i),
      .status_o          (status)
  );

  // Reset in the first cycle only, so the proof starts from the reset state
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // ENVIRONMENT

  // Straps hold, and the registers give one-cycle pulses as the register block does
  sr_coords_t   extent_q;
  sr_ctrl_cmd_t cmd_q;
  logic         [NumNetPorts-1:0] link_up_q;
  logic         [NumNetPorts-1:0] link_up_qq;
  logic         live_q;

  always_ff @(posedge clk_i) begin
    extent_q   <= extent_i;
    cmd_q      <= cmd_i;
    link_up_q  <= link_up_i;
    link_up_qq <= link_up_q;
    live_q     <= rst_ni;
  end

  always_comb begin
    if (live_q) assume (extent_i == extent_q);
    assume (extent_i[0] != '0);
  end

  // PROPERTIES

  sr_epoch_state_t epoch_q;
  logic            drain_run_q;  // drained, stable, not held and with no new trigger in the last cycle

  // A trigger in the cycle before can still reach the controller through its own input
  // registers, so the run is only owed when the inputs were quiet for two cycles.
  always_ff @(posedge clk_i) begin
    epoch_q     <= epoch;
    drain_run_q <= rst_ni && (epoch.phase == EpochDraining) && (drain_i == '0) && stable_i &&
        !run_hold_i && !newer_valid_i && (link_up_i == link_up_q) && (link_up_q == link_up_qq) &&
        (cmd_i.fault_override == cmd_q.fault_override) && (cmd_i.removal == cmd_q.removal) &&
        !cmd_i.override_write;
  end

  // Drain progress: a drained router with stable labels and no flagged neighbor left out runs
  // the target epoch in one cycle
  DrainRunsNextCycle :
  assert property (@(posedge clk_i) !rst_ni || !drain_run_q ||
      ((epoch.phase == EpochIdle) && (epoch.active == epoch_q.target)));

  // The route epoch is the active epoch while labeling and the target otherwise
  logic route_ok;

  assign route_ok = (epoch.phase == EpochLabeling) ? (epoch.route == epoch.active) :
      (epoch.route == epoch.target);

  RouteEpochLegal :
  assert property (@(posedge clk_i) !rst_ni || route_ok);

  IdleRunsTarget :
  assert property (@(posedge clk_i) !rst_ni || (epoch.phase != EpochIdle) ||
      (epoch.active == epoch.target));

  NoThirdPhase :
  assert property (@(posedge clk_i) !rst_ni || (epoch.phase != sr_epoch_phase_e'(2'd3)));

  // The active epoch only ever moves to the target
  ActiveOnlyToTarget :
  assert property (@(posedge clk_i) !rst_ni || !live_q || (epoch.active == epoch_q.active) ||
      (epoch.active == epoch_q.target) || (epoch.phase == EpochLabeling));

  // At most one record is taken per cycle
  logic [NumPorts+NumNetPorts-1:0] taken;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      taken[p] = in_record_ready[p] && in_record_i[p].valid;
    end
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      taken[NumPorts+n] = out_record_ready[n] && out_record_i[n].valid;
    end
  end

  OneRecordPerCycle :
  assert property (@(posedge clk_i) !rst_ni || ((taken & (taken - 1'b1)) == '0));

  QueueInRange :
  assert property (@(posedge clk_i) !rst_ni ||
      (status.record_count <= RecordCountWidth'(Cfg.RecordDepth)));

  PushOrDrop :
  assert property (@(posedge clk_i) !rst_ni || !(status.record_push && status.record_drop));

  // Node removal completes only from a cycle in which the router was idle and empty, every
  // live neighbor was clear and no link, override or command change was seen
  logic removal_clear_q;
  logic removal_done_q;
  logic any_offer;

  always_comb begin
    any_offer = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) any_offer |= in_record_i[p].valid;
    for (int unsigned n = 0; n < NumNetPorts; n++) any_offer |= out_record_i[n].valid;
  end

  always_ff @(posedge clk_i) begin
    removal_done_q  <= status.removal_done;
    removal_clear_q <= rst_ni && (epoch.phase == EpochIdle) && peers_clear_i && (empty_i == '1) &&
        (toward_i == '0) && eject_empty_i && !any_offer && cmd_i.removal &&
        (cmd_i.removal == cmd_q.removal) &&
        (cmd_i.fault_override[NumNetPorts-1:0] == cmd_q.fault_override[NumNetPorts-1:0]) &&
        (link_up_i == link_up_q) && (link_up_q == link_up_qq);
  end

  RemovalDoneOnlyWhenClear :
  assert property (@(posedge clk_i) !rst_ni || !live_q || !status.removal_done || removal_done_q ||
      removal_clear_q);

  RemovalDoneNeedsCommand :
  assert property (@(posedge clk_i) !rst_ni || !status.removal_done || cmd_i.removal);

endmodule
