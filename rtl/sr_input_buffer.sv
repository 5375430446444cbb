// Shared flit buffer, VC queues, head decode and stage 4 read of one input port.
module sr_input_buffer
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
    parameter  sr_port_t    PortIndex   = PortLocal,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1,
    localparam int unsigned CountWidth  = $clog2(Cfg.BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t                        node_i,
    input sr_coords_t                        extent_i,
    input sr_sb_word_t                       own_word_i,
    input sr_sb_word_t     [NumNetPorts-1:0] neighbor_word_i,
    input logic            [   NumPorts-1:0] port_up_i,
    input sr_epoch_state_t                   epoch_i,
    input logic                              link_up_i,

    input logic [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,

    // Stage 1, registered here
    input  sr_flit_t              flit_i,
    output logic     [NumVcs-1:0] stage_valid_o,

    // Occupancy and slot release
    output logic [ NumVcs-1:0][CountWidth-1:0] held_o,
    output logic                               release_o,
    output logic [VcWidth-1:0]                 release_vc_o,

    output sr_va_req_t   [NumVcs-1:0] va_req_o,
    input  sr_va_grant_t [NumVcs-1:0] va_grant_i,
    output sr_sa_req_t   [NumVcs-1:0] sa_req_o,
    input  sr_st_grant_t              st_grant_i,
    output sr_flit_t                  st_flit_o,

    // Fault path
    output logic           [NumVcs-1:0] drain_o,
    output logic                        empty_o,
    output logic           [NumVcs-1:0] poison_o,
    output sr_record_req_t              record_o,
    input  logic                        record_ready_i
);

  localparam int unsigned Depth = Cfg.BufDepth;
  localparam int unsigned SlotWidth = $clog2(Depth);
  localparam int unsigned MaxHeld = Depth - (NumVcs - 1) * Cfg.ReservedPerVc;
  localparam int unsigned WordIndexWidth = $clog2(NumNetPorts);
  localparam int unsigned LostDepth = 4;
  localparam int unsigned LostCountWidth = $clog2(LostDepth + 1);

  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    logic head;
    logic tail;
    logic poison;
  } ctrl_t;

  // Header fields the next-hop routes need
  typedef struct packed {
    sr_coords_t     dst;
    logic           ordered;
    logic           suspect;
    logic [1:0]     plane;
    sr_net_e        net;
    sr_port_t [1:0] cand_port;
  } rc_input_t;

  // Neighbor of a node across a network port
  function automatic sr_coords_t step(sr_coords_t node, sr_port_t port);
    sr_coords_t next;
    sr_port_t   offset;
    next   = node;
    offset = port - 1'b1;
    for (int unsigned d = 0; d < MaxDims; d++) begin
      if (port != PortLocal && offset[PortWidth-1:1] == (PortWidth - 1)'(d)) begin
        next[d] = offset[0] ? node[d] - 1'b1 : node[d] + 1'b1;
      end
    end
    return next;
  endfunction

  // STAGE 1 REGISTER

  sr_flit_t stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_q <= '0;
    else stage_q <= flit_i;
  end

  logic [NumVcs-1:0] incoming;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      incoming[v] = stage_q.valid && (stage_q.vc == VcWidth'(v));
    end
  end

  assign stage_valid_o = incoming;

  // QUEUE STATE

  logic  [ Depth-1:0]                 free_q;
  ctrl_t [ Depth-1:0]                 ctrl_q;
  slot_t [ Depth-1:0]                 next_q;
  slot_t [NumVcs-1:0]                 front_q;  // oldest flit not yet read
  slot_t [NumVcs-1:0]                 last_q;  // newest flit
  logic  [NumVcs-1:0][CountWidth-1:0] unread_q;
  logic  [NumVcs-1:0][CountWidth-1:0] held_q;  // slots in use, read or not

  ctrl_t [NumVcs-1:0]                 front_ctrl;
  slot_t [NumVcs-1:0]                 front_next;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      front_ctrl[v] = ctrl_q[front_q[v]];
      front_next[v] = next_q[front_q[v]];
    end
  end

  // STAGE 4 GRANT

  logic [VcWidth-1:0] read_vc;
  logic [ NumVcs-1:0] read;

  assign read_vc = st_grant_i.vc;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      read[v] = st_grant_i.valid && (read_vc == VcWidth'(v));
    end
  end

  // Lowest free slot
  slot_t write_slot;

  always_comb begin
    write_slot = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (free_q[i]) write_slot = slot_t'(i);
    end
  end

  // LINK AND PORT STATE

  logic                link_up_q;
  logic                link_drop;
  logic [NumPorts-1:0] port_up_q;
  logic [NumPorts-1:0] port_open_q;  // the local port is always open

  // Ports are seen down a cycle late, which keeps the link pins off the request path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q   <= 1'b0;
      port_up_q   <= '0;
      port_open_q <= '0;
    end else begin
      link_up_q   <= link_up_i;
      port_up_q   <= port_up_i;
      port_open_q <= {own_word_i.alive[NumNetPorts-1:0], 1'b1};
    end
  end

  assign link_drop = link_up_q && !link_up_i;

  // HEAD DECODE

  logic       [     NumVcs-1:0] vc_idle;
  logic       [     NumVcs-1:0] vc_closing;  // one-flit packet read, send confirmed now
  logic       [     NumVcs-1:0] vc_free;  // idle, or closing a one-flit packet
  logic       [     NumVcs-1:0] vc_sink;
  logic       [     NumVcs-1:0] decode_ok;
  logic       [     NumVcs-1:0] rewind;
  logic       [     NumVcs-1:0] retreat;
  logic       [     NumVcs-1:0] stray;  // read void after a rewind
  logic       [     NumVcs-1:0] front_ready;
  logic       [     NumVcs-1:0] tail_read;
  logic       [     NumVcs-1:0] behind_tail;  // head queued behind the tail read now
  logic       [     NumVcs-1:0] behind_in_stage;  // and still in the input register
  logic                         header_from_stage;
  slot_t      [     NumVcs-1:0] queued_slot;
  logic                         bypass_ready;
  logic                         use_front;
  logic                         decode_valid;
  logic       [    VcWidth-1:0] front_vc;
  logic       [    VcWidth-1:0] decode_vc;
  logic       [     NumVcs-1:0] decode;
  logic       [HeaderWidth-1:0] front_header;
  sr_header_t                   header;
  logic                         pref;
  logic                         favor_front_q;  // bypass won over a waiting front last cycle
  logic                         toggle_q;
  logic                         reroute_apply;

  // A head queued behind a tail is decoded in the cycle that tail is read, from the
  // header array at the tail's next pointer, or from the input register when it has
  // not been written yet. The tail still reads the old packet's VC state in this
  // cycle, and the decode overwrites it only at the clock edge. Behind a one-flit
  // packet the head waits for the cycle that confirms the send, because an unsent
  // flit rewinds and keeps the VC.
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      vc_free[v] = vc_idle[v] || vc_closing[v];
      tail_read[v] = read[v] && !stray[v] && front_ctrl[v].tail && !front_ctrl[v].head &&
          (unread_q[v] != '0);
      behind_tail[v] = tail_read[v] && (unread_q[v] > CountWidth'(1));
      behind_in_stage[v] = tail_read[v] && (unread_q[v] == CountWidth'(1)) && incoming[v] &&
          stage_q.head;
      front_ready[v] = vc_free[v] && (unread_q[v] != '0) && front_ctrl[v].head;
      if (behind_tail[v] || behind_in_stage[v]) front_ready[v] = 1'b1;
      front_ready[v] = front_ready[v] && decode_ok[v];
      queued_slot[v] = vc_free[v] ? front_q[v] : front_next[v];
    end
  end

  assign bypass_ready = stage_q.valid && stage_q.head && vc_free[stage_q.vc] &&
      (unread_q[stage_q.vc] == '0) && decode_ok[stage_q.vc];

  always_comb begin
    front_vc = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (front_ready[v]) front_vc = VcWidth'(v);
    end
  end

  // An empty VC decodes its head straight from the input register. A queued head that
  // lost to such a bypass decodes first in the next cycle, so it cannot be starved.
  // A re-route result takes the decode slot, and the head it displaces stays queued.
  assign use_front = (|front_ready) && (!bypass_ready || favor_front_q);
  assign decode_valid = (use_front || bypass_ready) && !reroute_apply;
  assign decode_vc = use_front ? front_vc : stage_q.vc;
  assign header_from_stage = !use_front || behind_in_stage[front_vc];
  assign header = sr_header_t'(header_from_stage ? stage_q.data[HeaderWidth-1:0] : front_header);
  assign pref = header.route.equal && (&header.route.cand_valid) && toggle_q;

  // A rewind keeps the VC on its packet, so a head behind that packet's tail waits
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      decode[v] = decode_valid && (decode_vc == VcWidth'(v)) && !rewind[v];
    end
  end

  // RE-ROUTE

  logic       [ NumVcs-1:0] reroute_req;
  sr_header_t [ NumVcs-1:0] vc_info;
  logic                     reroute_busy_q;
  logic                     reroute_done_q;
  logic       [VcWidth-1:0] reroute_vc_q;
  sr_header_t               reroute_info_q;
  sr_route_t                reroute_route_q;
  sr_route_t                reroute_route;
  logic       [VcWidth-1:0] reroute_pick;
  logic                     reroute_allowed;
  logic                     reroute_pref;

  always_comb begin
    reroute_pick = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (reroute_req[v]) reroute_pick = VcWidth'(v);
    end
  end

  // A head is re-routed once, with the new labels, so nothing is re-routed while
  // labeling or before the own word describes the route epoch
  assign reroute_allowed = (epoch_i.phase != EpochLabeling) && (own_word_i.epoch == epoch_i.route);
  assign reroute_apply = reroute_done_q && reroute_req[reroute_vc_q];
  assign reroute_pref = reroute_route_q.equal && (&reroute_route_q.cand_valid) && toggle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reroute_busy_q  <= 1'b0;
      reroute_done_q  <= 1'b0;
      reroute_vc_q    <= '0;
      reroute_info_q  <= '0;
      reroute_route_q <= '0;
    end else if (!reroute_busy_q) begin
      if ((|reroute_req) && reroute_allowed) begin
        reroute_busy_q <= 1'b1;
        reroute_vc_q   <= reroute_pick;
        reroute_info_q <= vc_info[reroute_pick];
      end
    end else if (!reroute_done_q) begin
      reroute_done_q  <= reroute_allowed;
      reroute_busy_q  <= reroute_allowed;
      reroute_route_q <= reroute_route;
    end else begin
      reroute_busy_q <= 1'b0;
      reroute_done_q <= 1'b0;
    end
  end

  // A suspect mark from another epoch is dropped, because its fault may have been repaired
  logic reroute_other_epoch;
  logic reroute_suspect;

  assign reroute_other_epoch = reroute_info_q.epoch != epoch_i.route;
  assign reroute_suspect = reroute_info_q.route.suspect && (PortIndex != PortLocal) &&
      !reroute_other_epoch;

  // The one route computation of this router for its own heads. The low bit of the VC
  // number is the VC within the class, and the local input uses VC0 of each class.
  sr_route_compute #(
      .Cfg(Cfg)
  ) u_reroute (
      .node_i       (node_i),
      .extent_i     (extent_i),
      .arrive_port_i(PortIndex),
      .arrival_vc_i (reroute_vc_q[0]),
      .fresh_i      (PortIndex == PortLocal),
      .dst_i        (reroute_info_q.dst),
      .plane_i      (reroute_info_q.route.plane),
      .net_i        (reroute_info_q.route.net),
      .ordered_i    (reroute_info_q.ordered),
      .suspect_i    (reroute_suspect),
      .usable_i     (own_word_i.usable),
      .alive_i      (own_word_i.alive),
      .route_o      (reroute_route)
  );

  logic unused_own_word;
  assign unused_own_word = ^{own_word_i.label, own_word_i.stability, own_word_i.removal,
                             own_word_i.reserved, own_word_i.behind, own_word_i.toward,
                             own_word_i.settled,
                             reroute_info_q.src,
                             reroute_info_q.tag, reroute_info_q.age,
                             reroute_info_q.msg_class, reroute_info_q.route.sink,
                             reroute_info_q.route.equal, reroute_info_q.route.cand_valid,
                             reroute_info_q.route.cand_port};

  // Decode inputs, from the header or from the re-route
  sr_route_t decode_route;
  logic      decode_pref;

  assign decode_route = reroute_apply ? reroute_route_q : header.route;
  assign decode_pref  = reroute_apply ? reroute_pref : pref;

  // NEXT-HOP ROUTES

  logic                    rc_valid_q;
  logic      [VcWidth-1:0] rc_vc_q;
  rc_input_t               rc_input_q;
  sr_route_t [        1:0] next_route;
  sr_epoch_t [        1:0] next_epoch;  // epoch of the word each route was made from

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_valid_q    <= 1'b0;
      rc_vc_q       <= '0;
      rc_input_q    <= '0;
      favor_front_q <= 1'b0;
      toggle_q      <= 1'b0;
    end else begin
      rc_valid_q    <= (|decode) || reroute_apply;
      favor_front_q <= bypass_ready && !use_front && (|front_ready);
      if (reroute_apply) begin
        rc_vc_q <= reroute_vc_q;
        rc_input_q <= '{
            dst: reroute_info_q.dst,
            ordered: reroute_info_q.ordered,
            suspect: reroute_route_q.suspect,
            plane: reroute_route_q.plane,
            net: reroute_route_q.net,
            cand_port: reroute_route_q.cand_port
        };
        if (reroute_route_q.equal) toggle_q <= !toggle_q;
      end else if (|decode) begin
        rc_vc_q <= decode_vc;
        rc_input_q <= '{
            dst: header.dst,
            ordered: header.ordered,
            suspect: header.route.suspect,
            plane: header.route.plane,
            net: header.route.net,
            cand_port: header.route.cand_port
        };
        if (header.route.equal) toggle_q <= !toggle_q;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_next_route
    sr_port_t                         port;
    logic        [WordIndexWidth-1:0] word_index;
    sr_sb_word_t                      word;
    sr_port_t                         arrive;
    logic                             arrive_vc;
    logic                             unused_word;

    assign port = rc_input_q.cand_port[c];
    assign word_index = (port == PortLocal || int'(port) > NumNetPorts) ? '0 :
        WordIndexWidth'(port - 1'b1);
    assign word = neighbor_word_i[word_index];
    assign arrive = (port == PortLocal) ? PortLocal : opposite_port(port);

    // The head carries the epoch of the neighbor's labels its next route was made from
    assign next_epoch[c] = (port == PortLocal || int'(port) > NumNetPorts) ? epoch_i.route :
        word.epoch;

    // The packet arrives at the next router on the candidate's output VC
    assign arrive_vc = vc_of(Cfg.NumDims, rc_input_q.plane, rc_input_q.net, port);
    assign unused_word = ^{
      word.label, word.stability, word.removal, word.reserved, word.behind, word.toward,
      word.settled
    };

    sr_route_compute #(
        .Cfg(Cfg)
    ) u_route_compute (
        .node_i       (step(node_i, port)),
        .extent_i     (extent_i),
        .arrive_port_i(arrive),
        .arrival_vc_i (arrive_vc),
        .fresh_i      (1'b0),
        .dst_i        (rc_input_q.dst),
        .plane_i      (rc_input_q.plane),
        .net_i        (rc_input_q.net),
        .ordered_i    (rc_input_q.ordered),
        .suspect_i    (rc_input_q.suspect),
        .usable_i     (word.usable),
        .alive_i      (word.alive),
        .route_o      (next_route[c])
    );
  end

  // CONFIRMATION

  logic                     confirm_q;
  logic       [VcWidth-1:0] confirm_vc_q;
  slot_t                    confirm_slot_q;
  sr_port_t                 confirm_port_q;
  logic                     confirm_head_q;
  logic                     confirm_tail_q;
  logic                     confirm_void_q;  // poisoned tail or rewound flit, no slot to free
  logic                     confirm_again_q;  // rewound flit, read again later
  sr_record_t               confirm_record_q;  // cut record of the flit's packet
  logic       [ NumVcs-1:0] head_confirm;
  logic                     confirm_free;

  // A flit read last cycle is on the output pins now. Its slot is freed only when its
  // port is up, or when it is not a head, because an unsent head is read again.
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      head_confirm[v] = confirm_q && !confirm_void_q && confirm_head_q &&
          (confirm_vc_q == VcWidth'(v));
    end
  end

  assign confirm_free = confirm_q && !confirm_void_q && !rewind[confirm_vc_q];

  logic [2**PortWidth-1:0] port_up_wide;
  logic                    confirm_up;

  assign port_up_wide = (2 ** PortWidth)'(port_up_i);
  assign confirm_up   = port_up_wide[confirm_port_q];

  // VC CONTROL

  logic           [NumVcs-1:0]               drop;
  logic           [NumVcs-1:0]               poison_tail;
  logic           [NumVcs-1:0][ VcWidth-1:0] out_vc;
  sr_route_t      [NumVcs-1:0]               out_route;
  sr_epoch_t      [NumVcs-1:0]               out_epoch;
  logic           [NumVcs-1:0][AgeWidth-1:0] out_age;
  sr_header_t                                stage_header;
  sr_record_req_t [NumVcs-1:0]               packet_record;
  sr_record_req_t [NumVcs-1:0]               trunc_record;
  logic           [NumVcs-1:0]               packet_take;
  logic           [NumVcs-1:0]               trunc_take;
  logic           [NumVcs-1:0]               vc_busy;
  sr_sa_req_t     [NumVcs-1:0]               vc_sa_req;

  assign stage_header = sr_header_t'(stage_q.data[HeaderWidth-1:0]);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    sr_input_vc #(
        .Cfg      (Cfg),
        .PortIndex(PortIndex),
        .Vc       (VcWidth'(v))
    ) u_vc (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .epoch_i           (epoch_i),
        .ovc_free_i        (ovc_free_i),
        .ovc_credit_i      (ovc_credit_i),
        .port_up_i         (port_up_q),
        .port_open_i       (port_open_q),
        .arrive_i          (incoming[v]),
        .arrive_head_i     (stage_q.head),
        .arrive_tail_i     (stage_q.tail),
        .arrive_header_i   (stage_header),
        .link_drop_i       (link_drop),
        .decode_i          (decode[v] || (reroute_apply && reroute_vc_q == VcWidth'(v))),
        .redecode_i        (reroute_apply && reroute_vc_q == VcWidth'(v)),
        .route_i           (decode_route),
        .header_i          (header),
        .pref_i            (decode_pref),
        .idle_o            (vc_idle[v]),
        .sink_o            (vc_sink[v]),
        .decode_ok_o       (decode_ok[v]),
        .next_route_valid_i(rc_valid_q && (rc_vc_q == VcWidth'(v))),
        .next_route_i      (next_route),
        .next_epoch_i      (next_epoch),
        .unread_i          (unread_q[v]),
        .incoming_i        (incoming[v]),
        .front_tail_i      (front_ctrl[v].tail),
        .va_req_o          (va_req_o[v]),
        .va_grant_i        (va_grant_i[v]),
        .sa_req_o          (vc_sa_req[v]),
        .read_i            (read[v]),
        .drop_i            (drop[v]),
        .poison_tail_o     (poison_tail[v]),
        .stray_o           (stray[v]),
        .out_vc_o          (out_vc[v]),
        .out_route_o       (out_route[v]),
        .out_epoch_o       (out_epoch[v]),
        .age_o             (out_age[v]),
        .head_confirm_i    (head_confirm[v]),
        .head_sent_i       (confirm_up),
        .rewind_o          (rewind[v]),
        .retreat_o         (retreat[v]),
        .closing_o         (vc_closing[v]),
        .reroute_req_o     (reroute_req[v]),
        .info_o            (vc_info[v]),
        .packet_record_o   (packet_record[v]),
        .packet_take_i     (packet_take[v]),
        .trunc_record_o    (trunc_record[v]),
        .trunc_take_i      (trunc_take[v]),
        .busy_o            (vc_busy[v]),
        .poison_o          (poison_o[v])
    );
  end

  // STAGE 4 READ AND HEADER REWRITE

  slot_t                          read_slot;
  ctrl_t                          read_ctrl;
  logic                           read_void;
  logic       [FlitDataWidth-1:0] read_data;
  sr_header_t                     read_header;

  assign read_slot = front_q[read_vc];
  assign read_ctrl = ctrl_q[read_slot];
  assign read_void = st_grant_i.valid && (poison_tail[read_vc] || stray[read_vc]);

  // An ejected head keeps the route of this router. A poisoned tail has no slot and
  // carries zero data.
  always_comb begin
    read_header       = sr_header_t'(read_data[HeaderWidth-1:0]);
    read_header.route = out_route[read_vc];
    read_header.epoch = out_epoch[read_vc];
    read_header.age   = out_age[read_vc];

    st_flit_o.valid   = st_grant_i.valid;
    st_flit_o.vc      = out_vc[read_vc];
    st_flit_o.head    = read_ctrl.head;
    st_flit_o.tail    = read_ctrl.tail;
    st_flit_o.poison  = read_ctrl.poison;
    st_flit_o.data    = read_data;
    if (read_ctrl.head && st_grant_i.port != PortLocal) begin
      st_flit_o.data[HeaderWidth-1:0] = read_header;
    end
    if (read_void) begin
      st_flit_o.head   = 1'b0;
      st_flit_o.tail   = 1'b1;
      st_flit_o.poison = 1'b1;
      st_flit_o.data   = '0;
    end
  end

  sr_ram_1r1w #(
      .Depth(Depth),
      .Width(FlitDataWidth)
  ) u_data_ram (
      .clk_i       (clk_i),
      .write_i     (stage_q.valid),
      .write_addr_i(write_slot),
      .write_data_i(stage_q.data),
      .read_addr_i (read_slot),
      .read_data_o (read_data)
  );

  sr_ram_1r1w #(
      .Depth(Depth),
      .Width(HeaderWidth)
  ) u_header_ram (
      .clk_i       (clk_i),
      .write_i     (stage_q.valid),
      .write_addr_i(write_slot),
      .write_data_i(stage_q.data[HeaderWidth-1:0]),
      .read_addr_i (queued_slot[front_vc]),
      .read_data_o (front_header)
  );

  // A flit read in the cycle its VC rewinds is read again later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_q        <= 1'b0;
      confirm_vc_q     <= '0;
      confirm_slot_q   <= '0;
      confirm_port_q   <= '0;
      confirm_head_q   <= 1'b0;
      confirm_tail_q   <= 1'b0;
      confirm_void_q   <= 1'b0;
      confirm_again_q  <= 1'b0;
      confirm_record_q <= '0;
    end else begin
      confirm_q <= st_grant_i.valid;
      confirm_vc_q <= read_vc;
      confirm_slot_q <= read_slot;
      confirm_port_q <= st_grant_i.port;
      confirm_head_q <= read_ctrl.head && !read_void;
      confirm_tail_q <= read_ctrl.tail || poison_tail[read_vc];
      confirm_void_q <= read_void || rewind[read_vc];
      confirm_again_q <= stray[read_vc] || rewind[read_vc];
      confirm_record_q <= '{
          kind: RecordCut,
          port: st_grant_i.port,
          vc: out_vc[read_vc],
          epoch: '0,
          tag: vc_info[read_vc].tag,
          src: vc_info[read_vc].src,
          dst: vc_info[read_vc].dst
      };
    end
  end

  // SINKING

  logic [ NumVcs-1:0] drop_ready;
  logic               drop_valid;
  logic [VcWidth-1:0] drop_vc;

  always_comb begin
    drop_vc = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      drop_ready[v] = vc_sink[v] && (unread_q[v] != '0);
      if (drop_ready[v]) drop_vc = VcWidth'(v);
    end
  end

  // A dropped flit takes the credit slot only when no sent flit needs it
  assign drop_valid = (|drop_ready) && !confirm_free;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      drop[v] = drop_valid && (drop_vc == VcWidth'(v));
    end
  end

  // SLOT RELEASE

  logic release_valid;
  logic [VcWidth-1:0] release_vc;
  slot_t release_slot;

  assign release_valid = confirm_free || drop_valid;
  assign release_vc    = confirm_free ? confirm_vc_q : drop_vc;
  assign release_slot  = confirm_free ? confirm_slot_q : front_q[drop_vc];

  assign release_o     = release_valid;
  assign release_vc_o  = release_vc;
  assign held_o        = held_q;

  // QUEUE UPDATE

  logic [NumVcs-1:0] advance;
  logic [NumVcs-1:0] released;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      advance[v]  = (read[v] && !poison_tail[v] && !stray[v]) || drop[v];
      released[v] = release_valid && (release_vc == VcWidth'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '1;
      ctrl_q   <= '0;
      next_q   <= '0;
      front_q  <= '0;
      last_q   <= '0;
      unread_q <= '0;
      held_q   <= '0;
    end else begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        unread_q[v] <= unread_q[v] + CountWidth'(incoming[v]) - CountWidth'(advance[v]);
        held_q[v]   <= held_q[v] + CountWidth'(incoming[v]) - CountWidth'(released[v]);
        if (advance[v]) front_q[v] <= front_next[v];
      end

      if (release_valid) free_q[release_slot] <= 1'b1;

      if (stage_q.valid) begin
        free_q[write_slot] <= 1'b0;
        ctrl_q[write_slot] <= '{head: stage_q.head, tail: stage_q.tail, poison: stage_q.poison};
        last_q[stage_q.vc] <= write_slot;

        // The last slot of an empty VC may already belong to another VC
        if (held_q[stage_q.vc] != '0) next_q[last_q[stage_q.vc]] <= write_slot;

        // The new flit is the front when nothing else is left to read
        if (unread_q[stage_q.vc] == CountWidth'(advance[stage_q.vc])) begin
          front_q[stage_q.vc] <= write_slot;
        end
      end

      // The unsent head is the front again, and a read in this cycle is undone
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (rewind[v]) begin
          front_q[v]  <= confirm_slot_q;
          unread_q[v] <= unread_q[v] + CountWidth'(incoming[v]) + CountWidth'(1);
        end
      end
    end
  end

  // RECORDS

  // A tail caught unsent, a poisoned one included, ends a packet whose head was sent, so
  // the packet is cut. Its VC has already left the packet and records nothing, so the
  // record is queued here. One link fall catches up to three tails of this port, those
  // read before the VCs see it, and the falls of several ports add up.
  logic                            tail_lost;
  logic                            lost_full;
  logic                            lost_valid;
  sr_record_t                      lost_record;
  logic                            lost_take;
  logic       [LostCountWidth-1:0] lost_count;

  assign tail_lost = confirm_q && !confirm_again_q && !confirm_head_q && confirm_tail_q &&
      !confirm_up;

  sr_fifo #(
      .Depth (LostDepth),
      .data_t(sr_record_t)
  ) u_lost_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tail_lost),
      .data_i (confirm_record_q),
      .full_o (lost_full),
      .pop_i  (lost_take),
      .valid_o(lost_valid),
      .data_o (lost_record),
      .count_o(lost_count)
  );

  // A tail is queued two cycles after its switch request, and one more tail can be read in
  // each of those cycles. Worms therefore stop asking while two records wait, which leaves
  // room for every tail already granted. Heads never queue a cut record and still ask.
  logic lost_guard;

  assign lost_guard = lost_count >= LostCountWidth'(LostDepth - 2);

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      sa_req_o[v]       = vc_sa_req[v];
      sa_req_o[v].valid = vc_sa_req[v].valid && (vc_sa_req[v].spec || !lost_guard);
    end
  end

  logic       record_valid_q;
  sr_record_t record_q;
  logic       record_load;
  logic       record_found;
  sr_record_t record_next;

  // Lost tails first, then truncations, then packet records, lowest VC first
  always_comb begin
    record_found = 1'b0;
    record_next  = '0;
    packet_take  = '0;
    trunc_take   = '0;
    lost_take    = 1'b0;
    record_load  = !record_valid_q || record_ready_i;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (packet_record[v].valid) begin
        record_found = 1'b1;
        record_next  = packet_record[v].record;
        packet_take  = NumVcs'(1) << v;
      end
    end
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (trunc_record[v].valid) begin
        record_found = 1'b1;
        record_next  = trunc_record[v].record;
        packet_take  = '0;
        trunc_take   = NumVcs'(1) << v;
      end
    end
    if (lost_valid) begin
      record_found = 1'b1;
      record_next  = lost_record;
      packet_take  = '0;
      trunc_take   = '0;
      lost_take    = 1'b1;
    end
    if (!record_load) begin
      packet_take = '0;
      trunc_take  = '0;
      lost_take   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else if (record_load) begin
      record_valid_q <= record_found;
      if (record_found) record_q <= record_next;
    end
  end

  // The epoch of a record is the one active when it is taken
  always_comb begin
    record_o.valid        = record_valid_q;
    record_o.record       = record_q;
    record_o.record.epoch = epoch_i.active;
  end

  assign empty_o = (held_q == '0) && !stage_q.valid && (vc_busy == '0);

  // OLD-EPOCH HEADS

  // Each held head has its own old bit, because a neighbor can send heads of several
  // epochs in any order. A head counts from its write cycle, before its bit is set.
  // Head epochs are compared for equality only, because a head can carry an epoch more
  // than seven behind the target, which serial order reads as newer.
  logic      [Depth-1:0]              old_q;
  logic      [Depth-1:0][VcWidth-1:0] slot_vc_q;
  sr_epoch_t                          target_q;
  slot_t                              decode_slot;

  // A head decoded from the input register is written in this cycle
  assign decode_slot = header_from_stage ? write_slot : queued_slot[front_vc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q     <= '0;
      slot_vc_q <= '0;
      target_q  <= '0;
    end else begin
      target_q <= epoch_i.target;

      if (stage_q.valid) begin
        old_q[write_slot]     <= stage_q.head && (stage_header.epoch != epoch_i.target);
        slot_vc_q[write_slot] <= stage_q.vc;
      end

      if ((|decode) && (header.epoch == epoch_i.target)) old_q[decode_slot] <= 1'b0;

      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (va_grant_i[v].valid) old_q[front_q[v]] <= 1'b0;
        if (rewind[v]) old_q[confirm_slot_q] <= vc_info[v].epoch != epoch_i.target;
        if (retreat[v]) old_q[front_q[v]] <= vc_info[v].epoch != epoch_i.target;
      end

      if (reroute_apply) old_q[front_q[reroute_vc_q]] <= 1'b0;

      if (epoch_i.target != target_q) old_q <= '1;
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      drain_o[v] = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        if (old_q[i] && !free_q[i] && ctrl_q[i].head && (slot_vc_q[i] == VcWidth'(v))) begin
          drain_o[v] = 1'b1;
        end
      end
      if (incoming[v] && stage_q.head && (stage_header.epoch != epoch_i.target)) begin
        drain_o[v] = 1'b1;
      end
      if (epoch_i.phase == EpochIdle) drain_o[v] = 1'b0;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  initial
    assert (Depth == 2 ** SlotWidth)
    else $error("sr_input_buffer needs a power-of-two depth");

  WriteFindsFreeSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q.valid |-> |free_q);

  ReleaseUsedSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid |-> !free_q[release_slot]);

  OneDecodePerCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(decode));

  ReadOrDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read & drop) == '0);

  NoFlitWhileLinkDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_i.valid |-> link_up_i);

  RecordHeldUntilReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_o.valid && !record_ready_i |=> record_o.valid && $stable(
      record_q
  ));

  OneRecordTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {packet_take, trunc_take, lost_take}
  ));

  LostTailRecordQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_lost |-> !lost_full);

  // One-flit packets included, no unsent head leaves its VC
  UnsentHeadRewound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_q && !confirm_void_q && confirm_head_q && !confirm_up |-> rewind[confirm_vc_q]);

  RerouteOnlyWithOwnWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reroute_busy_q && !reroute_done_q |=> reroute_done_q == $past(
      reroute_allowed
  ));

  ReroutedHeadStillWaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reroute_apply |-> !vc_idle[reroute_vc_q]);

  DecodeSlotIsHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|decode) && !header_from_stage |-> ctrl_q[decode_slot].head && !free_q[decode_slot]);

  DrainOnlyOutsideIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_o != '0 |-> epoch_i.phase != EpochIdle);

  // A head of another epoch than the target counts until allocated or re-routed
  DecodedOtherEpochStaysOld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|decode) && (header.epoch != epoch_i.target) |=> old_q[$past(
      decode_slot
  )]);

  EmptyNotDraining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> drain_o == '0);

  // After a tail the next flit of an idle VC must be a head
  IdleFrontIsHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (vc_idle[front_vc] && unread_q[front_vc] != '0) |-> front_ctrl[front_vc].head);

  BypassIsHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_q.valid && vc_idle[stage_q.vc] && unread_q[stage_q.vc] == '0) |-> stage_q.head);

  // The next-hop route of a head was computed for the VC the head leaves on
  HeadLeavesOnRoutedVc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_grant_i.valid && !read_void && read_ctrl.head && (st_grant_i.port != PortLocal) |->
      st_flit_o.vc[0] == vc_of(
      Cfg.NumDims, vc_info[read_vc].route.plane, vc_info[read_vc].route.net, st_grant_i.port
  ));

  localparam int unsigned LastPlane = Cfg.NumDims - 2;
  localparam int unsigned LastLd = plane_ld_dim(Cfg.NumDims, 2'(LastPlane));
  localparam int unsigned LastHd = plane_hd_dim(Cfg.NumDims, 2'(LastPlane));
  localparam sr_port_t LastHdPlus = dim_port(LastHd, 1'b0);
  localparam sr_port_t LastLdPlus = dim_port(LastLd, 1'b0);
  localparam sr_port_t LastLdMinus = dim_port(LastLd, 1'b1);

  logic reverse_ok;  // the decoded route may name the arrival port

  assign reverse_ok = (decode_route.plane == 2'(LastPlane)) &&
      (((decode_route.net == NetInc) && (PortIndex == LastHdPlus)) ||
       ((node_i[LastLd] == '0) && (PortIndex == LastLdPlus)) ||
       ((decode_route.net == NetInc) && (node_i[LastLd] == extent_i[LastLd]) &&
        (PortIndex == LastLdMinus)));

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
    HeldInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(held_q[v]) <= MaxHeld);

    UnreadWithinHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unread_q[v] <= held_q[v]);

    // The VC that reads a tail leaves the cut of that packet to the port
    OneCutRecordPerPacket :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tail_lost && confirm_vc_q == VcWidth'(v) |->
        !(packet_record[v].valid && packet_record[v].record.kind == RecordCut && !$past(
        packet_record[v].valid
    )));

    // Only heads ask for the switch while the cut records could fill the queue
    WormWaitsForLostRoom :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lost_guard && sa_req_o[v].valid |-> sa_req_o[v].spec);

    AdvanceHasFlit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) advance[v] |-> unread_q[v] != '0);

    // Packets follow each other whole, so the flit behind a tail opens the next one
    BehindTailIsHead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        behind_tail[v] |-> ctrl_q[front_next[v]].head);

    IncomingBehindTailIsHead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tail_read[v] && unread_q[v] == CountWidth'(1) && incoming[v] |-> stage_q.head);

    ReleaseHasFlit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) released[v] |-> held_q[v] != '0);

    RewindToHead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rewind[v] |-> confirm_q && confirm_vc_q == VcWidth'(v) && ctrl_q[confirm_slot_q].head);

    // A one-flit packet keeps its slot until its send is confirmed
    ClosingHoldsSlot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_closing[v] |-> head_confirm[v] && !read[v] && held_q[v] != '0 &&
        ctrl_q[confirm_slot_q].tail);

    DecodeAfterClosingOnlyWhenSent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decode[v] && vc_closing[v] |-> confirm_up && !rewind[v]);

    // A head that lost its output VC before it was read counts for the drain again
    RetreatMarksOld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retreat[v] && (vc_info[v].epoch != epoch_i.target) |=> old_q[$past(
        front_q[v]
    )]);

    for (genvar c = 0; c < 2; c++) begin : g_cand_check
      // A route sends a packet back on the port it came from only in the return after the
      // top row detour and in the deroute at the last plane's ld = 0 face
      NoReversal :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decode[v] && decode_route.cand_valid[c] && !decode_route.sink && PortIndex != PortLocal
          |-> decode_route.cand_port[c] != PortIndex || reverse_ok);

      CandidateInBuild :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          decode[v] && decode_route.cand_valid[c] && !decode_route.sink
          |-> int'(decode_route.cand_port[c]) < NumPorts);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
