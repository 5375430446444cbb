// Local eject side with one queue and one output VC per class.
module sr_local_output
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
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

  localparam int unsigned CountWidth = $clog2(Cfg.EjectDepth + 1);

  typedef logic [CountWidth-1:0] count_t;

  localparam count_t QueueDepth = count_t'(Cfg.EjectDepth);

  sr_local_flit_t push_flit;

  assign push_flit = '{
          head: xbar_flit_i.head,
          tail: xbar_flit_i.tail,
          poison: xbar_flit_i.poison,
          data: xbar_flit_i.data
      };

  // PER-CLASS QUEUES

  logic [NumClasses-1:0] push;
  logic [NumClasses-1:0] pop;
  logic [NumClasses-1:0] full;  // only checked by the assertions
  logic [NumClasses-1:0] busy_q;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    localparam logic [VcWidth-1:0] Slot = VcWidth'(c * VcsPerClass);

    count_t count;

    assign push[c] = sel_i.valid && (sel_i.vc == Slot);
    assign pop[c]  = eject_valid_o[c] && eject_ready_i[c];

    sr_fifo #(
        .Depth (Cfg.EjectDepth),
        .data_t(sr_local_flit_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[c]),
        .data_i (push_flit),
        .full_o (full[c]),
        .pop_i  (pop[c]),
        .valid_o(eject_valid_o[c]),
        .data_o (eject_flit_o[c]),
        .count_o(count)
    );

    // Output VC state, held from allocation until the tail is written
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) busy_q[c] <= 1'b0;
      else busy_q[c] <= (busy_q[c] | alloc_i[Slot]) & ~(push[c] & xbar_flit_i.tail);
    end

    // The space check leaves out this cycle's pop to keep eject_ready_i off the allocator path
    assign ovc_free_o[Slot]     = !busy_q[c] && !alloc_i[Slot];
    assign ovc_credit_o[Slot]   = (count + count_t'(push[c])) < QueueDepth;
    assign ovc_free_o[Slot+1]   = 1'b0;
    assign ovc_credit_o[Slot+1] = 1'b0;
  end

  // The second VC slot of each class is never allocated at the local port
  logic unused_alloc;
  logic unused_select;
  assign unused_alloc  = ^{alloc_i[1], alloc_i[3]};
  assign unused_select = ^{sel_i.in_port, xbar_flit_i.vc, xbar_flit_i.valid, full};

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // Declared outside the loop because Verilator 5.052 checks a |=> property against the
  // wrong iteration when it uses a net declared inside a generate loop.
  logic [NumClasses-1:0] eject_held;
  assign eject_held = eject_valid_o & ~eject_ready_i;

  SelectLocalVc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_i.valid |-> !sel_i.vc[0]);

  AllocLocalVc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i[1] && !alloc_i[3]);

  FlitMatchesSelect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_i.valid |->
      xbar_flit_i.valid && (xbar_flit_i.vc == sel_i.vc));

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_check
    NoPushWhenFull :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push[c] |-> !full[c]);

    AllocOnlyFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i[c*VcsPerClass] |-> !busy_q[c]);

    PushOnlyHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push[c] |->
        busy_q[c] || alloc_i[c*VcsPerClass]);

    EjectStable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eject_held[c] |=> eject_valid_o[c]);

    EjectFlitStable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eject_held[c] |=> $stable(
        eject_flit_o[c]
    ));

    NoEjectInReset :
    assert property (@(posedge clk_i) !rst_ni |-> !eject_valid_o[c]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
