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
    output sr_epoch_state_t                           epoch_o,
    output logic                                      start_o,
    output logic                                      run_o,
    input  logic                                      newer_valid_i,
    input  sr_epoch_t                                 newer_epoch_i,
    input  logic                                      stable_i,
    input  logic                                      run_hold_i,  // a flagged neighbor is left out
    input  logic            [StabilityWidth-1:0]      settled_i,
    input  logic                                      peers_clear_i,
    input  logic            [    MaxSubnets-1:0][1:0] label_i,

    // Ports
    input  logic           [   NumPorts-1:0][NumVcs-1:0] drain_i,
    input  logic           [   NumPorts-1:0]             empty_i,
    input  logic           [NumNetPorts-1:0]             toward_i,           // output port in use
    input  logic                                         eject_empty_i,
    input  sr_record_req_t [   NumPorts-1:0]             in_record_i,
    output logic           [   NumPorts-1:0]             in_record_ready_o,
    input  sr_record_req_t [NumNetPorts-1:0]             out_record_i,
    output logic           [NumNetPorts-1:0]             out_record_ready_o,

    // Local port
    output logic inject_enable_o,
    output logic ordered_hold_o,
    output logic epoch_change_o,

    // Registers
    input  sr_ctrl_cmd_t    cmd_i,
    output sr_ctrl_status_t status_o
);

  localparam int unsigned JoinWidth = $clog2(4 * Cfg.RefreshPeriod + 1);
  localparam logic [JoinWidth-1:0] JoinAlone = JoinWidth'(4 * Cfg.RefreshPeriod);
  localparam logic [JoinWidth-1:0] JoinLive = JoinWidth'(2 * Cfg.RefreshPeriod);
  localparam int unsigned NumRequesters = NumPorts + NumNetPorts;
  localparam int unsigned QueueCountWidth = $clog2(Cfg.RecordDepth + 1);

  typedef logic [StabilityWidth-1:0] count_t;

  function automatic logic epoch_newer(sr_epoch_t a, sr_epoch_t b);
    sr_epoch_t distance;
    distance = a - b;
    return (distance != '0) && !distance[EpochWidth-1];
  endfunction

  count_t diameter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) diameter_q <= '0;
    else diameter_q <= count_t'(diameter(Cfg.NumDims, extent_i));
  end

  // TRIGGERS

  // A write of the same OVERRIDE value leaves the copy equal, so it is no trigger
  logic [NumNetPorts-1:0] link_up_q;
  logic                   link_change_q;
  logic [NumNetPorts-1:0] override_q;
  logic                   override_change;
  logic                   removal_q;
  logic                   removal_change;
  logic                   local_trigger;

  assign override_change = cmd_i.fault_override[NumNetPorts-1:0] != override_q;
  assign removal_change  = cmd_i.removal != removal_q;
  assign local_trigger   = link_change_q || override_change || removal_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q     <= '0;
      link_change_q <= 1'b0;
      override_q    <= '0;
      removal_q     <= 1'b0;
    end else begin
      link_up_q     <= link_up_i;
      link_change_q <= link_up_i != link_up_q;
      override_q    <= cmd_i.fault_override[NumNetPorts-1:0];
      removal_q     <= cmd_i.removal;
    end
  end

  // JOIN AFTER RESET

  logic [JoinWidth-1:0] wait_q;  // cycles since reset
  logic [JoinWidth-1:0] live_wait_q;  // cycles since reset with a link up
  logic                 join_timeout;

  assign join_timeout = (wait_q == JoinAlone) || (live_wait_q == JoinLive);

  // EPOCH STATE

  sr_epoch_phase_e phase_q;
  sr_epoch_phase_e phase_d;
  sr_epoch_t       active_q;
  sr_epoch_t       active_d;
  sr_epoch_t       target_q;
  sr_epoch_t       target_d;
  sr_epoch_t       route_q;
  sr_epoch_t       route_d;
  logic            valid_q;  // the router holds an epoch
  logic            valid_d;
  logic            joined_q;  // the router has run an epoch since reset
  logic            joined_d;
  logic            start_q;
  logic            start_d;
  logic            run_q;
  logic            run_d;
  logic            alone_q;  // every link was down since the epoch was last adopted
  logic            deferred_q;  // a trigger waits for the run of a target seven ahead
  logic            deferred_d;
  logic            adopt;
  logic            newer_hit;
  logic            capped;
  logic            held;
  logic            trigger;
  logic            drain_clear;
  sr_epoch_t       bumped;
  sr_epoch_t       new_epoch;

  // A neighbor epoch past active + 7 waits for a run, so target never laps active
  assign adopt = valid_q && alone_q && newer_valid_i;
  assign newer_hit = newer_valid_i && (!valid_q || alone_q || (epoch_newer(
      newer_epoch_i, target_q
  ) && epoch_newer(
      newer_epoch_i, active_q
  )));
  assign capped = (target_q - active_q) == sr_epoch_t'(7);
  assign drain_clear = drain_i == '0;
  assign bumped = target_q + 1'b1;

  // A trigger while target is seven ahead is held until that target runs and then starts
  // target + 1. Restarting the target under its own number would leave routers that already
  // ran it with labels the trigger has made wrong.
  assign held = valid_q && capped && !adopt;
  assign trigger = (local_trigger || deferred_q) && !held;

  always_comb begin
    deferred_d = deferred_q;
    if (!valid_q || start_d) deferred_d = 1'b0;
    else if (local_trigger && held) deferred_d = 1'b1;
  end

  // Triggers in one cycle merge, and a newer neighbor epoch wins when it is past target + 1
  always_comb begin
    if (!valid_q) new_epoch = newer_hit ? newer_epoch_i : '0;
    else if (adopt) new_epoch = newer_epoch_i + sr_epoch_t'(local_trigger || deferred_q);
    else if (newer_hit && (!trigger || epoch_newer(newer_epoch_i, bumped)))
      new_epoch = newer_epoch_i;
    else new_epoch = bumped;
  end

  always_comb begin
    phase_d  = phase_q;
    active_d = active_q;
    target_d = target_q;
    valid_d  = valid_q;
    joined_d = joined_q;
    start_d  = 1'b0;
    run_d    = 1'b0;

    if (!valid_q ? (newer_hit || join_timeout) : (newer_hit || trigger)) begin
      // Until the first run active follows target, so the joining router routes in the
      // epoch it is joining. An adopted epoch is joined the same way.
      start_d  = 1'b1;
      valid_d  = 1'b1;
      phase_d  = EpochLabeling;
      target_d = new_epoch;
      if (!joined_q || adopt) begin
        active_d = new_epoch;
        joined_d = 1'b0;
      end
    end else if (valid_q) begin
      unique case (phase_q)
        EpochLabeling: begin
          if (stable_i) phase_d = EpochDraining;
        end
        EpochDraining: begin
          if (!stable_i) begin
            phase_d = EpochLabeling;
          end else if (drain_clear && !run_hold_i) begin
            phase_d  = EpochIdle;
            active_d = target_q;
            joined_d = 1'b1;
            run_d    = 1'b1;
          end
        end
        default: ;
      endcase
    end

    route_d = (phase_d == EpochLabeling) ? active_d : target_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= EpochLabeling;
      active_q    <= '0;
      target_q    <= '0;
      route_q     <= '0;
      valid_q     <= 1'b0;
      joined_q    <= 1'b0;
      alone_q     <= 1'b0;
      deferred_q  <= 1'b0;
      start_q     <= 1'b0;
      run_q       <= 1'b0;
      wait_q      <= '0;
      live_wait_q <= '0;
    end else begin
      phase_q  <= phase_d;
      active_q <= active_d;
      target_q <= target_d;
      route_q  <= route_d;
      valid_q  <= valid_d;
      joined_q <= joined_d;
      alone_q  <= (valid_q && (link_up_q == '0)) || (alone_q && !adopt);
      deferred_q <= deferred_d;
      start_q  <= start_d;
      run_q    <= run_d;
      if (!valid_q) begin
        if (wait_q != JoinAlone) wait_q <= wait_q + 1'b1;
        if ((link_up_q != '0) && (live_wait_q != JoinLive)) live_wait_q <= live_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    epoch_o        = '0;
    epoch_o.phase  = phase_q;
    epoch_o.active = active_q;
    epoch_o.target = target_q;
    epoch_o.route  = route_q;
  end

  assign start_o = start_q;
  assign run_o   = run_q;

  // EPOCH-CHANGE INDICATION

  logic epoch_change_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_change_q <= 1'b1;
    else if (phase_q != EpochIdle) epoch_change_q <= 1'b1;
    else if (settled_i == diameter_q + 1'b1) epoch_change_q <= 1'b0;
  end

  assign epoch_change_o = epoch_change_q;
  assign ordered_hold_o = epoch_change_q;

  // NODE REMOVAL

  // The removal of an epoch is sampled when it starts and carried to the active epoch on run.
  // The done level is gated by the command itself, so a clear written in the cycle the
  // removal completes keeps the status low and the register block sees no rise.
  logic removal_target_q;
  logic removal_active_q;
  logic removal_done_q;
  logic inject_enable_q;
  logic [   NumPorts-1:0] in_record_valid;
  logic [NumNetPorts-1:0] out_record_valid;
  logic record_offered;
  logic removal_empty;  // nothing held, in use or on offer anywhere in the router
  logic removal_ready;
  logic removal_done;

  assign removal_done = removal_done_q && cmd_i.removal;

  assign record_offered = (|in_record_valid) || (|out_record_valid);

  assign removal_empty = (empty_i == '1) && (toward_i == '0) && eject_empty_i && !record_offered;

  // A tail caught unsent at a falling link is queued as a cut record after its VC is idle, so
  // the link and trigger terms hold the rule off until the epoch that the fall starts
  assign removal_ready = removal_q && removal_active_q && (phase_q == EpochIdle) &&
      !local_trigger && !deferred_q && (link_up_i == link_up_q) && peers_clear_i &&
      removal_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      removal_target_q <= 1'b0;
      removal_active_q <= 1'b0;
      removal_done_q   <= 1'b0;
      inject_enable_q  <= 1'b0;
    end else begin
      if (start_d) removal_target_q <= cmd_i.removal;
      if (run_d) removal_active_q <= removal_target_q;

      removal_done_q  <= cmd_i.removal && (removal_done_q || removal_ready);

      inject_enable_q <= joined_d && !cmd_i.removal;
    end
  end

  assign inject_enable_o = inject_enable_q;

  // RECORD ARBITRATION

  // The epoch-change record takes the run cycle, and port records wait in their ports
  logic       [NumRequesters-1:0]                    offering;
  logic       [NumRequesters-1:0]                    request;
  logic       [NumRequesters-1:0]                    grant;
  logic       [NumRequesters-1:0]                    last_q;      // last winner, one-hot
  logic       [NumRequesters-1:0]                    after_last;  // sources after the last winner
  logic       [NumRequesters-1:0][NumRequesters-1:0] ahead;       // bit j of row i: j served first
  sr_record_t [NumRequesters-1:0]                    offered;
  sr_record_t                                        chosen;
  sr_record_t                                        epoch_record;
  sr_record_t                                        push_record;
  logic                                              offer;

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_request
    assign in_record_valid[p] = in_record_i[p].valid;
    assign offering[p] = in_record_i[p].valid;
    assign offered[p] = in_record_i[p].record;
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_out_request
    assign out_record_valid[n] = out_record_i[n].valid;
    assign offering[NumPorts+n] = out_record_i[n].valid;
    assign offered[NumPorts+n] = out_record_i[n].record;
  end

  assign request = offering & {NumRequesters{!run_q}};

  // Round robin from the source after the last winner. The service order is decoded from the
  // last-winner register, so a source's ready is only its valid against the valids ahead of it
  // and run_q is applied last. This keeps the offer-to-ready path inside the record budget.
  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int unsigned i = 0; i < NumRequesters; i++) begin
      after_last[i] = passed;
      passed |= last_q[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRequesters; i++) begin
      for (int unsigned j = 0; j < NumRequesters; j++) begin
        ahead[i][j] = (after_last[j] && !after_last[i]) ||
            ((after_last[j] == after_last[i]) && (j < i));
      end
    end
  end

  for (genvar i = 0; i < NumRequesters; i++) begin : g_grant
    assign grant[i] = request[i] && ((offering & ahead[i]) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= '0;
    else if (grant != '0) last_q <= grant;
  end

  assign in_record_ready_o  = grant[NumPorts-1:0];
  assign out_record_ready_o = grant[NumRequesters-1:NumPorts];

  always_comb begin
    chosen = '0;
    for (int unsigned i = 0; i < NumRequesters; i++) begin
      if (grant[i]) chosen |= offered[i];
    end
    chosen.epoch = active_q;
  end

  always_comb begin
    epoch_record       = '0;
    epoch_record.kind  = RecordEpochChange;
    epoch_record.epoch = active_q;
  end

  assign offer       = run_q || (grant != '0);
  assign push_record = run_q ? epoch_record : chosen;

  // RECORD QUEUE

  // A pop in the same cycle makes room first, so a full queue drops only without one
  logic                             queue_full;
  logic                             queue_valid;
  sr_record_t                       queue_front;
  logic       [QueueCountWidth-1:0] queue_count;
  logic                             pop;
  logic                             push;
  logic                             drop;

  assign pop  = cmd_i.record_pop && queue_valid;
  assign push = offer && (!queue_full || pop);
  assign drop = offer && queue_full && !pop;

  sr_fifo #(
      .Depth (Cfg.RecordDepth),
      .data_t(sr_record_t)
  ) u_record_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_record),
      .full_o (queue_full),
      .pop_i  (pop),
      .valid_o(queue_valid),
      .data_o (queue_front),
      .count_o(queue_count)
  );

  // RECORD COUNT

  // The count is kept beside the queue rather than taken from the FIFO, whose population
  // count of the valid flags is too deep for the status budget
  logic [QueueCountWidth-1:0] record_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) record_count_q <= '0;
    else if (push && !pop) record_count_q <= record_count_q + 1'b1;
    else if (pop && !push) record_count_q <= record_count_q - 1'b1;
  end

  logic            push_q;
  logic            drop_q;
  sr_port_t        event_port_q;
  sr_record_kind_e event_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q       <= 1'b0;
      drop_q       <= 1'b0;
      event_port_q <= '0;
      event_kind_q <= RecordRouteFail;
    end else begin
      push_q <= push;
      drop_q <= drop;
      if (offer) begin
        event_port_q <= push_record.port;
        event_kind_q <= push_record.kind;
      end
    end
  end

  // STATUS

  always_comb begin
    status_o              = '0;
    status_o.epoch        = epoch_o;
    status_o.epoch_change = epoch_change_q;
    status_o.epoch_run    = run_q;
    status_o.label        = label_i;
    status_o.removal_done = removal_done;
    status_o.record_valid = queue_valid;
    status_o.record       = queue_valid ? queue_front : '0;
    status_o.record_count = RecordCountWidth'(record_count_q);
    status_o.record_push  = push_q;
    status_o.record_drop  = drop_q;
    status_o.event_port   = event_port_q;
    status_o.event_kind   = event_kind_q;
  end

  // The register block raises OVERRIDE changes through the value compare above
  logic unused_cmd;
  assign unused_cmd = cmd_i.override_write ^ (^cmd_i.fault_override);

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  PhaseKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q inside {EpochIdle, EpochLabeling, EpochDraining});

  IdleNeverDrains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == EpochIdle |=> phase_q != EpochDraining);

  IdleOnlyByRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q != EpochIdle ##1 phase_q == EpochIdle |-> run_q);

  RunFromDraining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> $past(
      phase_q
  ) == EpochDraining && phase_q == EpochIdle && active_q == target_q);

  StartEntersLabeling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_q |-> phase_q == EpochLabeling && valid_q);

  StartRunExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_q && run_q));

  TargetForward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      valid_q
  ) && !$past(
      adopt
  ) && target_q != $past(
      target_q
  ) |-> epoch_newer(
      target_q, $past(target_q)
  ));

  ActiveForward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      joined_q
  ) && !$past(
      adopt
  ) && active_q != $past(
      active_q
  ) |-> epoch_newer(
      active_q, $past(active_q)
  ));

  RouteActiveOrTarget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      route_q == active_q || route_q == target_q);

  IdleEpochsEqual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == EpochIdle |-> active_q == target_q && route_q == active_q);

  DrainingRoutesTarget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == EpochDraining |-> route_q == target_q);

  LabelingRoutesActive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == EpochLabeling |-> route_q == active_q);

  LabelingTargetNewer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      joined_q && phase_q != EpochIdle |-> epoch_newer(
      target_q, active_q
  ));

  JoiningEpochsEqual :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !joined_q |-> active_q == target_q);

  InjectAfterJoin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_enable_o |-> joined_q);

  HoldIsIndication :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ordered_hold_o == epoch_change_o);

  IndicationOutsideIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q != EpochIdle |=> epoch_change_o);

  RemovalDoneNeedsCommand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) removal_done_q |-> removal_q);

  RemovalDoneWhenReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) removal_done && !$past(
      removal_done
  ) |-> $past(
      removal_ready
  ));

  // Nothing enters a removed router while the command stays set
  RemovedStaysEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) removal_done |-> removal_empty);

  TargetWithinSeven :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (target_q - active_q) <= sr_epoch_t'(7));

  // A trigger at seven ahead starts nothing until the run, and the run is followed by target + 1
  TriggerHeldAtSeven :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held && local_trigger |=> deferred_q && !start_q && target_q == $past(
      target_q
  ));

  DeferredOnlyAtSeven :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deferred_q |-> capped || run_q);

  DeferredStartsAfterRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deferred_q && !capped && !adopt |=> start_q && !deferred_q && target_q != $past(
      target_q
  ));

  NoRestartUnderSameNumber :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q && $past(
      valid_q && joined_q && !adopt
  ) |-> target_q != $past(
      target_q
  ));

  DrainRunsNextCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_q == EpochDraining && drain_clear && stable_i && !run_hold_i && !newer_valid_i &&
      !local_trigger |=>
      phase_q == EpochIdle && run_q && active_q == $past(
      target_q
  ));

  ReadyOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {in_record_ready_o, out_record_ready_o}
  ));

  ReadyToRequester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~request) == '0);

  NoPortRecordInRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> grant == '0);

  // The record grant must match the shared round-robin arbiter it was unrolled from
  logic [NumRequesters-1:0] reference_grant;

  sr_arbiter #(
      .N        (NumRequesters),
      .NumLevels(1)
  ) u_reference_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (request),
      .level_i('0),
      .take_i (|reference_grant),
      .grant_o(reference_grant)
  );

  GrantIsRoundRobin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant == reference_grant);

  PushOrDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer |-> (push ^ drop));

  DropOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> queue_full && !pop);

  CountBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count <= QueueCountWidth'(Cfg.RecordDepth));

  RecordCountIsQueueCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_count_q == queue_count);

  // A held record stays offered until it is taken
  for (genvar p = 0; p < NumPorts; p++) begin : g_in_hold
    InRecordHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_record_i[p].valid && !in_record_ready_o[p] |=> in_record_i[p].valid);
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_out_hold
    OutRecordHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_record_i[n].valid && !out_record_ready_o[n] |=> out_record_i[n].valid);
  end

  if (Cfg.RecordDepth < 2) begin : g_depth_check
    $error("RecordDepth must be at least 2");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
