// Local injection port: injection route, header fill and one VC per class.
module sr_local_input
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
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

  localparam int unsigned CountWidth = $clog2(Cfg.BufDepth + 1);
  localparam int unsigned ClassDepth = Cfg.BufDepth / NumClasses;

  // Each class uses VC 0 of its class on the local port
  function automatic logic [VcWidth-1:0] class_vc(int unsigned msg_class);
    return VcWidth'(msg_class * VcsPerClass);
  endfunction

  logic [NumClasses-1:0] ready_q;
  logic [NumClasses-1:0] accept;

  assign accept = inject_valid_i & ready_q;

  // INJECTION ROUTE AND HEADER

  sr_flit_t [NumClasses-1:0] class_flit;

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    sr_header_t header;
    sr_header_t filled;
    sr_route_t  route;

    assign header = sr_header_t'(inject_flit_i[c].data[HeaderWidth-1:0]);

    sr_route_compute #(
        .Cfg(Cfg)
    ) u_route_compute (
        .node_i       (node_i),
        .extent_i     (extent_i),
        .arrive_port_i(PortLocal),
        .arrival_vc_i (1'b0),
        .fresh_i      (1'b1),
        .dst_i        (header.dst),
        .plane_i      (2'd0),
        .net_i        (NetInc),
        .ordered_i    (header.ordered),
        .suspect_i    (1'b0),
        .usable_i     (own_word_i.usable),
        .alive_i      (own_word_i.alive),
        .route_o      (route)
    );

    always_comb begin
      filled               = header;
      filled.src           = node_i;
      filled.msg_class     = sr_class_e'(c);
      filled.age           = '0;
      filled.epoch         = epoch_i.route;
      filled.route         = route;

      class_flit[c].valid  = accept[c];
      class_flit[c].vc     = class_vc(c);
      class_flit[c].head   = inject_flit_i[c].head;
      class_flit[c].tail   = inject_flit_i[c].tail;
      class_flit[c].poison = inject_flit_i[c].poison;
      class_flit[c].data   = inject_flit_i[c].data;
      if (inject_flit_i[c].head) class_flit[c].data[HeaderWidth-1:0] = filled;
    end
  end

  // WRITE ORDER

  // The buffer takes one flit a cycle. When both classes are taken together the
  // response flit waits one cycle in the skid register, which also keeps the flits
  // of one class in order.
  sr_flit_t skid_q;
  sr_flit_t skid_d;
  sr_flit_t write_flit;

  always_comb begin
    skid_d     = '0;
    write_flit = '0;
    if (skid_q.valid) begin
      write_flit = skid_q;
      if (accept[0]) skid_d = class_flit[0];
      else if (accept[1]) skid_d = class_flit[1];
    end else if (accept[0]) begin
      write_flit = class_flit[0];
      if (accept[1]) skid_d = class_flit[1];
    end else if (accept[1]) begin
      write_flit = class_flit[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) skid_q <= '0;
    else skid_q <= skid_d;
  end

  // BUFFER

  logic [ NumVcs-1:0]                 stage_valid;
  logic [ NumVcs-1:0][CountWidth-1:0] held;
  logic                               slot_release;
  logic [VcWidth-1:0]                 slot_release_vc;
  logic                               buffer_empty;
  logic [ NumVcs-1:0]                 unused_poison;

  sr_input_buffer #(
      .Cfg      (Cfg),
      .PortIndex(PortLocal)
  ) u_buffer (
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
      .link_up_i      (1'b1),
      .flit_i         (write_flit),
      .stage_valid_o  (stage_valid),
      .held_o         (held),
      .release_o      (slot_release),
      .release_vc_o   (slot_release_vc),
      .va_req_o       (va_req_o),
      .va_grant_i     (va_grant_i),
      .sa_req_o       (sa_req_o),
      .st_grant_i     (st_grant_i),
      .st_flit_o      (st_flit_o),
      .drain_o        (drain_o),
      .empty_o        (buffer_empty),
      .poison_o       (unused_poison),
      .record_o       (record_o),
      .record_ready_i (record_ready_i)
  );

  assign empty_o = buffer_empty && !skid_q.valid;

  // HEAD ADMISSION

  logic [NumClasses-1:0] in_packet_q;
  logic [NumClasses-1:0] in_packet;  // after this cycle's flit
  logic [NumClasses-1:0] unordered_offered;
  logic [NumClasses-1:0] allow;
  logic                  hold;
  logic [NumClasses-1:0] offered_ordered;

  for (genvar c = 0; c < NumClasses; c++) begin : g_offered
    sr_header_t offered;
    assign offered = sr_header_t'(inject_flit_i[c].data[HeaderWidth-1:0]);
    assign offered_ordered[c] = offered.ordered;

    logic unused_offered;
    assign unused_offered = ^{offered.tag, offered.age, offered.route, offered.epoch,
                              offered.msg_class, offered.src, offered.dst};
  end

  // Ready is a register, so the hold is taken from the phase a cycle ahead of
  // ordered_hold_i. An unordered head offered during the hold is taken in the next
  // cycle, which needs the NI to keep offering it.
  assign hold = ordered_hold_i || (epoch_i.phase != EpochIdle);

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      in_packet[c] = accept[c] ? !inject_flit_i[c].tail : in_packet_q[c];
      unordered_offered[c] = inject_valid_i[c] && !accept[c] && inject_flit_i[c].head &&
          !offered_ordered[c];
      allow[c] = in_packet[c] || (inject_enable_i && (!hold || unordered_offered[c]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_packet_q <= '0;
    else in_packet_q <= in_packet;
  end

  // INJECT READY

  logic [NumClasses-1:0] space;
  logic [NumClasses-1:0] want;
  logic [NumClasses-1:0] ready_d;
  logic                  turn_q;  // class preferred when only one can be ready

  // Flits of a class held after this cycle, in the buffer, its input register and the skid
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      int unsigned occupancy;
      occupancy = int'(held[class_vc(c)]) + int'(stage_valid[class_vc(c)]);
      if (write_flit.valid && write_flit.vc == class_vc(c)) occupancy += 1;
      if (skid_d.valid && skid_d.vc == class_vc(c)) occupancy += 1;
      if (slot_release && (slot_release_vc == class_vc(c))) occupancy -= 1;
      space[c] = (occupancy < ClassDepth) && allow[c];
    end
  end

  // While the skid is full only one class can be taken, preferably one offering a flit
  assign want = space & inject_valid_i;

  always_comb begin
    ready_d = space;
    if (skid_d.valid) begin
      ready_d = '0;
      if (&want) ready_d[turn_q] = 1'b1;
      else if (|want) ready_d = want;
      else if (space[turn_q]) ready_d[turn_q] = 1'b1;
      else ready_d = space;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      turn_q  <= 1'b0;
    end else begin
      ready_q <= ready_d;
      if (skid_d.valid && (&want)) turn_q <= !turn_q;
    end
  end

  assign inject_ready_o = ready_q;

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic hold_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q   <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      hold_q   <= hold;
      enable_q <= inject_enable_i;
    end
  end

  // Nothing taken is ever lost between the skid and the buffer input
  NoFlitLost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(
      accept
  ) + int'(skid_q.valid)) == (int'(write_flit.valid) + int'(skid_d.valid)));

  OneClassWhileSkidFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_q.valid |-> $onehot0(ready_q));

  for (genvar c = 0; c < NumClasses; c++) begin : g_class_check
    ClassWithinShare :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(held[class_vc(
        c
    )]) + int'(stage_valid[class_vc(
        c
    )]) <= ClassDepth);

    InjectFraming :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[c] |-> inject_flit_i[c].head == !in_packet_q[c]);

    // Ready for a head is raised only from a cycle with injection enabled
    NoHeadWhileDisabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[c] && !in_packet_q[c] |-> enable_q);

    NoOrderedHeadDuringHold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[c] && !in_packet_q[c] && hold_q |-> !offered_ordered[c]);
  end

  OnlyClassVcsUsed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_valid & ~(NumVcs'(1) | (NumVcs'(1) << VcsPerClass))) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
