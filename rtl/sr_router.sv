// Fault-tolerant planar-adaptive wormhole router, 3D or 4D build from one configuration.
module sr_router
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d,
    parameter type flit_t = sr_flit_t,
    parameter type credit_t = sr_credit_t,
    parameter type apb_req_t = sr_apb_req_t,
    parameter type apb_rsp_t = sr_apb_rsp_t,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic         [NumNetPorts-1:0] link_up_i,
    input  flit_t        [NumNetPorts-1:0] flit_i,
    output flit_t        [NumNetPorts-1:0] flit_o,
    input  credit_t      [NumNetPorts-1:0] credit_i,
    output credit_t      [NumNetPorts-1:0] credit_o,
    input  sr_sideband_t [NumNetPorts-1:0] sideband_i,
    output sr_sideband_t [NumNetPorts-1:0] sideband_o,

    input  logic           [NumClasses-1:0] inject_valid_i,
    output logic           [NumClasses-1:0] inject_ready_o,
    input  sr_local_flit_t [NumClasses-1:0] inject_flit_i,
    output logic           [NumClasses-1:0] eject_valid_o,
    input  logic           [NumClasses-1:0] eject_ready_i,
    output sr_local_flit_t [NumClasses-1:0] eject_flit_o,
    output logic                            epoch_change_o,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  // FAULT CONTROL

  sr_sb_word_t                         own_word;
  sr_sb_word_t     [NumNetPorts-1:0]   neighbor_word;
  logic            [   NumPorts-1:0]   port_up;
  logic            [ MaxSubnets-1:0][1:0] own_label;
  sr_epoch_state_t                     epoch;
  logic                                epoch_start;
  logic                                epoch_run;
  logic                                newer_valid;
  sr_epoch_t                           newer_epoch;
  logic                                labels_stable;
  logic                                run_hold;
  logic            [StabilityWidth-1:0] settled;
  logic                                peers_clear;
  logic            [NumNetPorts-1:0]   port_toward;
  logic                                eject_empty;
  sr_ctrl_cmd_t                        ctrl_cmd;
  sr_ctrl_status_t                     ctrl_status;

  logic           [   NumPorts-1:0][NumVcs-1:0] drain;
  logic           [   NumPorts-1:0]             port_empty;
  sr_record_req_t [   NumPorts-1:0]             in_record;
  logic           [   NumPorts-1:0]             in_record_ready;
  sr_record_req_t [NumNetPorts-1:0]             out_record;
  logic           [NumNetPorts-1:0]             out_record_ready;
  logic                                         inject_enable;
  logic                                         ordered_hold;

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
      .override_i     (ctrl_cmd.fault_override[NumNetPorts-1:0]),
      .removal_i      (ctrl_cmd.removal),
      .toward_i       (port_toward),
      .epoch_i        (epoch),
      .start_i        (epoch_start),
      .run_i          (epoch_run),
      .newer_valid_o  (newer_valid),
      .newer_epoch_o  (newer_epoch),
      .stable_o       (labels_stable),
      .run_hold_o     (run_hold),
      .settled_o      (settled),
      .peers_clear_o  (peers_clear),
      .own_word_o     (own_word),
      .neighbor_word_o(neighbor_word),
      .port_up_o      (port_up),
      .label_o        (own_label)
  );

  sr_reconfig #(
      .Cfg(Cfg)
  ) u_reconfig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .extent_i          (extent_i),
      .link_up_i         (link_up_i),
      .epoch_o           (epoch),
      .start_o           (epoch_start),
      .run_o             (epoch_run),
      .newer_valid_i     (newer_valid),
      .newer_epoch_i     (newer_epoch),
      .stable_i          (labels_stable),
      .run_hold_i        (run_hold),
      .settled_i         (settled),
      .peers_clear_i     (peers_clear),
      .label_i           (own_label),
      .drain_i           (drain),
      .empty_i           (port_empty),
      .toward_i          (port_toward),
      .eject_empty_i     (eject_empty),
      .in_record_i       (in_record),
      .in_record_ready_o (in_record_ready),
      .out_record_i      (out_record),
      .out_record_ready_o(out_record_ready),
      .inject_enable_o   (inject_enable),
      .ordered_hold_o    (ordered_hold),
      .epoch_change_o    (epoch_change_o),
      .cmd_i             (ctrl_cmd),
      .status_o          (ctrl_status)
  );

  // ALLOCATION SIGNALS

  sr_va_req_t   [NumPorts-1:0][NumVcs-1:0] va_req;
  sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] va_grant;
  sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] va_win;
  logic         [NumPorts-1:0][NumVcs-1:0] va_alloc;
  sr_sa_req_t   [NumPorts-1:0][NumVcs-1:0] sa_req;
  sr_st_grant_t [NumPorts-1:0]             st_grant;
  sr_xbar_sel_t [NumPorts-1:0]             xbar_sel;
  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free;
  logic         [NumPorts-1:0][NumVcs-1:0] ovc_credit;
  sr_flit_t     [NumPorts-1:0]             in_flit;
  sr_flit_t     [NumPorts-1:0]             out_flit;

  // LOCAL INPUT

  sr_local_input #(
      .Cfg(Cfg)
  ) u_local_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .extent_i       (extent_i),
      .own_word_i     (own_word),
      .neighbor_word_i(neighbor_word),
      .port_up_i      (port_up),
      .epoch_i        (epoch),
      .ovc_free_i     (ovc_free),
      .ovc_credit_i   (ovc_credit),
      .inject_enable_i(inject_enable),
      .ordered_hold_i (ordered_hold),
      .inject_valid_i (inject_valid_i),
      .inject_ready_o (inject_ready_o),
      .inject_flit_i  (inject_flit_i),
      .va_req_o       (va_req[0]),
      .va_grant_i     (va_grant[0]),
      .sa_req_o       (sa_req[0]),
      .st_grant_i     (st_grant[0]),
      .st_flit_o      (in_flit[0]),
      .drain_o        (drain[0]),
      .empty_o        (port_empty[0]),
      .record_o       (in_record[0]),
      .record_ready_i (in_record_ready[0])
  );

  // NETWORK INPUTS

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_input
    sr_input_port #(
        .Cfg      (Cfg),
        .PortIndex(sr_port_t'(n + 1)),
        .flit_t   (flit_t),
        .credit_t (credit_t)
    ) u_input_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .node_i         (node_i),
        .extent_i       (extent_i),
        .link_up_i      (link_up_i[n]),
        .flit_i         (flit_i[n]),
        .credit_o       (credit_o[n]),
        .own_word_i     (own_word),
        .neighbor_word_i(neighbor_word),
        .port_up_i      (port_up),
        .epoch_i        (epoch),
        .ovc_free_i     (ovc_free),
        .ovc_credit_i   (ovc_credit),
        .va_req_o       (va_req[n+1]),
        .va_grant_i     (va_grant[n+1]),
        .sa_req_o       (sa_req[n+1]),
        .st_grant_i     (st_grant[n+1]),
        .st_flit_o      (in_flit[n+1]),
        .drain_o        (drain[n+1]),
        .empty_o        (port_empty[n+1]),
        .record_o       (in_record[n+1]),
        .record_ready_i (in_record_ready[n+1])
    );
  end

  // ALLOCATORS

  sr_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (va_req),
      .ovc_free_i(ovc_free),
      .grant_o   (va_grant),
      .win_o     (va_win),
      .alloc_o   (va_alloc)
  );

  sr_sw_alloc #(
      .Cfg(Cfg)
  ) u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (sa_req),
      .ovc_free_i  (ovc_free),
      .ovc_credit_i(ovc_credit),
      .va_win_i    (va_win),
      .st_grant_o  (st_grant),
      .xbar_sel_o  (xbar_sel)
  );

  // CROSSBAR

  sr_crossbar #(
      .Cfg(Cfg)
  ) u_crossbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_flit_i (in_flit),
      .sel_i     (xbar_sel),
      .out_flit_o(out_flit)
  );

  // LOCAL OUTPUT

  sr_local_output #(
      .Cfg(Cfg)
  ) u_local_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .xbar_flit_i  (out_flit[0]),
      .sel_i        (xbar_sel[0]),
      .alloc_i      (va_alloc[0]),
      .ovc_free_o   (ovc_free[0]),
      .ovc_credit_o (ovc_credit[0]),
      .eject_valid_o(eject_valid_o),
      .eject_ready_i(eject_ready_i),
      .eject_flit_o (eject_flit_o)
  );

  // NETWORK OUTPUTS

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_output
    sr_output_port #(
        .Cfg      (Cfg),
        .PortIndex(sr_port_t'(n + 1)),
        .flit_t   (flit_t),
        .credit_t (credit_t)
    ) u_output_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .link_up_i   (link_up_i[n]),
        .credit_i    (credit_i[n]),
        .flit_o      (flit_o[n]),
        .xbar_flit_i (out_flit[n+1]),
        .sel_i       (xbar_sel[n+1]),
        .alloc_i     (va_alloc[n+1]),
        .ovc_free_o  (ovc_free[n+1]),
        .ovc_credit_o(ovc_credit[n+1]),
        .record_o      (out_record[n]),
        .record_ready_i(out_record_ready[n]),
        .toward_o      (port_toward[n])
    );
  end

  // A packet bound for the local port holds its input VC until the tail is queued, so the
  // queues alone cover the eject side for node removal
  assign eject_empty = eject_valid_o == '0;

  // REGISTERS

  logic [NumNetPorts-1:0] flit_in_pulse;
  logic [NumNetPorts-1:0] flit_out_pulse;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_count
    assign flit_in_pulse[n]  = flit_i[n].valid & link_up_i[n];
    assign flit_out_pulse[n] = flit_o[n].valid & link_up_i[n];
  end

  sr_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_o     (irq_o),
      .node_i    (node_i),
      .extent_i  (extent_i),
      .link_up_i (link_up_i),
      .flit_in_i (flit_in_pulse),
      .flit_out_i(flit_out_pulse),
      .cmd_o     (ctrl_cmd),
      .status_i  (ctrl_status)
  );

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned NumRecordSources = NumPorts + NumNetPorts;
  localparam int unsigned WaitWidth = $clog2(NumRecordSources + 1);

  // Record service: each offered record is taken within one round of the sources,
  // not counting the cycles in which an epoch is run
  logic [NumRecordSources-1:0]                source_valid;
  logic [NumRecordSources-1:0]                source_ready;
  logic [NumRecordSources-1:0][WaitWidth-1:0] source_wait_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_source
    assign source_valid[p] = in_record[p].valid;
    assign source_ready[p] = in_record_ready[p];
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_out_source
    assign source_valid[NumPorts+n] = out_record[n].valid;
    assign source_ready[NumPorts+n] = out_record_ready[n];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumRecordSources; i++) begin
        if (!source_valid[i] || source_ready[i]) source_wait_q[i] <= '0;
        else if (!epoch_run) source_wait_q[i] <= source_wait_q[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NumRecordSources; i++) begin : g_source_check
    RecordTakenWithinRound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        source_wait_q[i] < WaitWidth'(NumRecordSources));
  end

  // Selection: a head whose preferred output VC is not free, a held port included, and
  // whose other one is free gets that output VC allocated, to itself or to another head
  logic [2**PortWidth-1:0][NumVcs-1:0] free_wide;
  logic [2**PortWidth-1:0][NumVcs-1:0] alloc_wide;

  assign free_wide  = (2 ** PortWidth * NumVcs)'(ovc_free);
  assign alloc_wide = (2 ** PortWidth * NumVcs)'(va_alloc);

  for (genvar p = 0; p < NumPorts; p++) begin : g_select_port
    for (genvar v = 0; v < NumVcs; v++) begin : g_select_vc
      logic                   pref;
      logic     [        1:0] cand_free;
      logic                   move_q;  // the other candidate must be allocated now
      sr_port_t               move_port_q;
      logic     [VcWidth-1:0] move_vc_q;

      assign pref = va_req[p][v].pref;

      for (genvar c = 0; c < 2; c++) begin : g_cand
        assign cand_free[c] = va_req[p][v].cand_valid[c] &&
            free_wide[va_req[p][v].cand_port[c]][va_req[p][v].cand_vc[c]];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          move_q      <= 1'b0;
          move_port_q <= '0;
          move_vc_q   <= '0;
        end else begin
          move_q <= va_req[p][v].valid && !va_grant[p][v].valid && !cand_free[pref] &&
              cand_free[!pref];
          move_port_q <= va_req[p][v].cand_port[!pref];
          move_vc_q <= va_req[p][v].cand_vc[!pref];
        end
      end

      OtherCandidateTaken :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          move_q |-> alloc_wide[move_port_q][move_vc_q]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
