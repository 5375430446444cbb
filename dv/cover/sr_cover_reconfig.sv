// Fault record kinds, epoch phases and phase changes of one router.
module sr_cover_reconfig
  import sr_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input sr_epoch_state_t epoch_o,
    input logic            start_o,
    input sr_ctrl_status_t status_o
);

  sr_epoch_phase_e phase;
  logic            push;
  sr_record_kind_e kind;

  assign phase = epoch_o.phase;
  assign push  = status_o.record_push;
  assign kind  = status_o.event_kind;

  // RECORDS ENTERING THE QUEUE

  KindRouteFail : cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && kind == RecordRouteFail);
  KindCut : cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && kind == RecordCut);
  KindUnconfirmed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && kind == RecordUnconfirmed);
  KindTruncation : cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && kind == RecordTruncation);
  KindEpochChange : cover property (@(posedge clk_i) disable iff (!rst_ni)
      push && kind == RecordEpochChange);

  // PHASES

  PhaseIdle : cover property (@(posedge clk_i) disable iff (!rst_ni) phase == EpochIdle);
  PhaseLabeling : cover property (@(posedge clk_i) disable iff (!rst_ni) phase == EpochLabeling);
  PhaseDraining : cover property (@(posedge clk_i) disable iff (!rst_ni) phase == EpochDraining);

  // PHASE CHANGES

  IdleToLabeling : cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase == EpochIdle ##1 phase == EpochLabeling);
  LabelingToDraining : cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase == EpochLabeling ##1 phase == EpochDraining);
  DrainingToIdle : cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase == EpochDraining ##1 phase == EpochIdle);
  DrainingToLabeling : cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase == EpochDraining ##1 phase == EpochLabeling);
  RestartWhileLabeling : cover property (@(posedge clk_i) disable iff (!rst_ni)
      phase == EpochLabeling ##1 start_o && phase == EpochLabeling);

endmodule

bind sr_reconfig sr_cover_reconfig u_cover_reconfig (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .epoch_o (epoch_o),
    .start_o (start_o),
    .status_o(status_o)
);
