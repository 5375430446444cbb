// Control of one input VC from head decode to the tail read, with its fault state.
module sr_input_vc
  import sr_pkg::*;
#(
    parameter  sr_cfg_t                   Cfg        = SrCfg3d,
    parameter  sr_port_t                  PortIndex  = PortLocal,
    parameter  logic        [VcWidth-1:0] Vc         = '0,
    localparam int unsigned               NumPorts   = 2 * Cfg.NumDims + 1,
    localparam int unsigned               CountWidth = $clog2(Cfg.BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_epoch_state_t                            epoch_i,
    input logic            [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic            [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,
    input logic            [NumPorts-1:0]             port_up_i,     // registered copy
    input logic            [NumPorts-1:0]             port_open_i,   // neighbor alive in the route epoch, registered

    // Arrival in stage 2
    input logic       arrive_i,
    input logic       arrive_head_i,
    input logic       arrive_tail_i,
    input sr_header_t arrive_header_i,
    input logic       link_drop_i,      // first cycle with the link down

    // Head decode, or a re-route result for the waiting head
    input  logic       decode_i,
    input  logic       redecode_i,
    input  sr_route_t  route_i,
    input  sr_header_t header_i,
    input  logic       pref_i,
    output logic       idle_o,
    output logic       sink_o,
    output logic       decode_ok_o,

    // Next-hop routes, one cycle after decode
    input logic            next_route_valid_i,
    input sr_route_t [1:0] next_route_i,
    input sr_epoch_t [1:0] next_epoch_i,

    // Queue state
    input logic [CountWidth-1:0] unread_i,     // written and not yet read
    input logic                  incoming_i,   // flit in the input register
    input logic                  front_tail_i,

    // Allocation
    output sr_va_req_t   va_req_o,
    input  sr_va_grant_t va_grant_i,
    output sr_sa_req_t   sa_req_o,

    // Stage 4 read and sinking
    input  logic                     read_i,
    input  logic                     drop_i,
    output logic                     poison_tail_o,  // next read is the poisoned tail
    output logic                     stray_o,        // read granted before a rewind
    output logic      [ VcWidth-1:0] out_vc_o,
    output sr_route_t                out_route_o,
    output sr_epoch_t                out_epoch_o,
    output logic      [AgeWidth-1:0] age_o,

    // Head on the output pins, and whether its port was up
    input logic head_confirm_i,
    input logic head_sent_i,
    output logic rewind_o,
    output logic retreat_o,  // allocated head back to waiting, not read
    output logic closing_o,  // one-flit packet read, its send not yet confirmed

    // Re-route at this router
    output logic       reroute_req_o,
    output sr_header_t info_o,

    // Records, epoch filled in by the port
    output sr_record_req_t packet_record_o,
    input  logic           packet_take_i,
    output sr_record_req_t trunc_record_o,
    input  logic           trunc_take_i,

    output logic busy_o,
    output logic poison_o  // poisoned tail or its record pending
);

  typedef enum logic [1:0] {
    VcIdle,
    VcWait,    // waiting for an output VC
    VcActive,  // output VC held until the tail is read
    VcSink     // dropping up to the tail
  } state_e;

  state_e                                 state_q;
  logic       [         1:0]              cand_valid_q;
  sr_port_t   [         1:0]              cand_port_q;
  logic                                   equal_q;
  logic                                   pref_q;
  logic                                   cand_q;
  logic       [         1:0][VcWidth-1:0] cand_vc_q;
  sr_route_t  [         1:0]              next_route_q;
  sr_epoch_t  [         1:0]              next_epoch_q;
  logic       [AgeWidth-1:0]              age_q;
  logic                                   head_read_q;
  logic                                   head_sent_q;  // head seen on the pins with the port up
  logic                                   closing_q;  // one-flit packet waits for its confirmation
  logic                                   first_q;  // first cycle after decode
  logic                                   second_q;  // second cycle after decode
  logic                                   stale_q;  // epoch neither active nor target at wait start
  logic                                   rerouted_q;  // route recomputed at this router
  logic       [         1:0]              cand_known_q;  // port in use when next-hop routes were made
  sr_header_t                             info_q;  // header of the packet, route fields as now

  // DECODE

  logic                                   sink;
  logic       [         1:0][VcWidth-1:0] cand_vc;

  assign sink = route_i.sink || (route_i.cand_valid == '0);

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      cand_vc[c] = {
        Vc[VcWidth-1], vc_of(Cfg.NumDims, route_i.plane, route_i.net, route_i.cand_port[c])
      };
    end
  end

  // CANDIDATES WITH PORTS UP

  logic     [2**PortWidth-1:0] up;  // indexed by any port number
  logic     [2**PortWidth-1:0] open;
  logic     [             1:0] next_fail;
  logic     [             1:0] cand_up;
  logic                        hold_first;
  logic                        pref;
  logic                        all_down;
  logic                        reroute_need;
  sr_port_t                    out_port;

  assign up   = (2 ** PortWidth)'(port_up_i);
  assign open = (2 ** PortWidth)'(port_open_i);

  // A candidate whose next-hop route fails counts as down, so a head left without one is
  // re-routed. Only labels that moved under a head's route make this happen. In idle, and
  // after a re-route here, the same route would come back, so the candidates are taken as
  // they are and a failure is sunk at the next router.
  assign hold_first = first_q && !rerouted_q && (epoch_i.phase != EpochIdle);

  // A neighbor that is dead in the router's own word of the route epoch (removed, or named
  // by OVERRIDE) is never allocated, whatever route the head brought. Its port still counts
  // as up for the worms already on it.
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      next_fail[c] = next_route_q[c].sink && !first_q && !rerouted_q &&
          (epoch_i.phase != EpochIdle);
      cand_up[c] = cand_valid_q[c] && up[cand_port_q[c]] && open[cand_port_q[c]] &&
          cand_known_q[c] && !next_fail[c];
    end
  end

  assign pref = cand_up[pref_q] ? pref_q : !pref_q;

  // EQUAL CHOICE

  // Rank of each candidate from the output VC state, free with a credit first
  logic [2**PortWidth-1:0][NumVcs-1:0] free_wide;
  logic [2**PortWidth-1:0][NumVcs-1:0] credit_wide;
  logic [             1:0][       1:0] rank;
  logic                                pref_next;

  assign free_wide   = (2 ** PortWidth * NumVcs)'(ovc_free_i);
  assign credit_wide = (2 ** PortWidth * NumVcs)'(ovc_credit_i);

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      logic free;
      logic credit;
      free    = free_wide[cand_port_q[c]][cand_vc_q[c]];
      credit  = credit_wide[cand_port_q[c]][cand_vc_q[c]];
      rank[c] = !cand_up[c] ? 2'd0 : (free && credit) ? 2'd2 : free ? 2'd1 : 2'd0;
    end
    pref_next = pref_q;
    if (rank[1] > rank[0]) pref_next = 1'b1;
    if (rank[0] > rank[1]) pref_next = 1'b0;
  end
  assign all_down = (cand_valid_q != '0) && (cand_up == '0);
  assign reroute_need = stale_q || (all_down && (epoch_i.phase != EpochLabeling));
  assign out_port = cand_port_q[cand_q];

  // REQUESTS

  logic granted;
  logic active;
  logic waiting;
  logic cand;
  logic more;
  logic heads_none;
  logic poison_q;
  logic poison_current;  // the pending poisoned tail ends this packet
  logic virtual_read;

  // The VC allocator grant is registered, so a head granted last cycle is active now
  assign granted = (state_q == VcWait) && va_grant_i.valid;
  assign active  = (state_q == VcActive) || granted;
  assign waiting = (state_q == VcWait) && !va_grant_i.valid;
  assign cand    = (state_q == VcActive) ? cand_q : va_grant_i.cand;

  assign poison_current = poison_q && heads_none && (state_q != VcIdle);
  // A switch request raised in the cycle of a rewind can still be granted. That read
  // finds the VC waiting again and is void.
  logic rewound_q;
  logic read;

  assign read = read_i && !rewound_q;
  assign stray_o = read_i && rewound_q;
  assign virtual_read = read && (unread_i == '0);

  // Another flit of the worm exists beyond the one read this cycle
  always_comb begin
    if (virtual_read || closing_q) begin
      more = 1'b0;
    end else if (read) begin
      more = !front_tail_i && ((unread_i > CountWidth'(1)) ||
                               ((unread_i == CountWidth'(1)) && incoming_i) || poison_current);
    end else begin
      more = (unread_i != '0) || incoming_i || poison_current;
    end
  end

  logic ask;

  // The next-hop routes are registered at the end of the first cycle after decode, so
  // outside idle the first request waits for them. This keeps the route computation off the
  // allocation path.
  assign ask = waiting && !reroute_need && (cand_up != '0) && !hold_first;

  always_comb begin
    va_req_o.valid      = ask;
    va_req_o.equal      = equal_q;
    va_req_o.pref       = pref;
    va_req_o.cand_valid = cand_up;
    va_req_o.cand_port  = cand_port_q;
    va_req_o.cand_vc    = cand_vc_q;
    va_req_o.age        = age_q;
  end

  // An active worm stops asking once its port is seen down
  always_comb begin
    sa_req_o.valid = ask || (active && more && up[cand_port_q[cand]]);
    sa_req_o.spec  = !active;
    sa_req_o.port  = cand_port_q[active ? cand : pref];
    sa_req_o.vc    = cand_vc_q[active ? cand : pref];
    sa_req_o.age   = age_q;
  end

  assign idle_o        = (state_q == VcIdle);
  assign sink_o        = (state_q == VcSink);
  assign poison_tail_o = poison_current && (state_q == VcActive) && (unread_i == '0);
  assign out_vc_o      = cand_vc_q[cand];
  assign out_route_o   = next_route_q[cand];
  assign out_epoch_o   = next_epoch_q[cand];
  assign age_o         = age_q;
  assign reroute_req_o = (state_q == VcWait) && reroute_need;
  assign info_o        = info_q;

  // LINK DOWN AT THE SENDER

  logic cut;
  logic retreat;

  // A head on the pins while its port was down was not sent. The VC rewinds to it,
  // which the buffer mirrors by restoring the front slot.
  assign rewind_o = head_confirm_i && !head_sent_i && (state_q == VcActive) && head_read_q &&
      !head_sent_q;
  assign retreat_o = retreat;
  assign closing_o = closing_q;

  // Port seen down after the head left: the rest of the worm is dropped. A tail read in
  // that cycle ends the packet instead, and the port records it if it is caught unsent.
  assign cut = (state_q == VcActive) && head_sent_q && !up[out_port];

  // Port seen down before the head was read: back to allocation
  assign retreat = (state_q == VcActive) && !head_read_q && !read && !up[out_port];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rewound_q <= 1'b0;
    else rewound_q <= rewind_o;
  end

  // QUEUED HEADS

  logic [CountWidth-1:0] heads_q;  // heads in the queue not yet decoded
  logic                  arrive_head;
  logic                  take_head;

  assign heads_none  = (heads_q == '0);
  assign arrive_head = arrive_i && arrive_head_i;
  assign take_head   = decode_i && !redecode_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) heads_q <= '0;
    else heads_q <= heads_q + CountWidth'(arrive_head) - CountWidth'(take_head);
  end

  // LINK DOWN AT THE RECEIVER

  logic                      open_q;  // last packet's tail has not arrived
  logic                      drop_seen_q;
  sr_coords_t                open_src_q;
  sr_coords_t                open_dst_q;
  logic       [TagWidth-1:0] open_tag_q;
  logic                      open_after;
  logic                      sink_stop;

  assign open_after = arrive_i ? !arrive_tail_i : open_q;

  logic unused_arrive;
  assign unused_arrive = ^{arrive_header_i.route, arrive_header_i.age, arrive_header_i.ordered,
                           arrive_header_i.msg_class, arrive_header_i.epoch};

  // A worm being sunk ends with its last flit, without a poisoned tail
  assign sink_stop = (state_q == VcSink) && poison_current && (unread_i == '0) && !incoming_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      drop_seen_q <= 1'b0;
      poison_q    <= 1'b0;
      open_src_q  <= '0;
      open_dst_q  <= '0;
      open_tag_q  <= '0;
    end else begin
      drop_seen_q <= link_drop_i && open_after;
      if (arrive_head) begin
        open_src_q <= arrive_header_i.src;
        open_dst_q <= arrive_header_i.dst;
        open_tag_q <= arrive_header_i.tag;
      end

      if (link_drop_i) begin
        open_q <= 1'b0;
        if (open_after) poison_q <= 1'b1;
      end else begin
        open_q <= open_after;
      end

      if ((virtual_read && !rewind_o) || sink_stop) poison_q <= 1'b0;
    end
  end

  // RECORDS

  logic       packet_valid_q;
  sr_record_t packet_q;
  logic       trunc_valid_q;
  sr_record_t trunc_q;
  logic       fail_set;
  logic       cut_set;
  logic       trunc_set;

  assign fail_set  = decode_i && sink;
  assign cut_set   = cut && !(read && (front_tail_i || virtual_read));
  assign trunc_set = drop_seen_q && !((state_q == VcSink) && poison_current);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_valid_q <= 1'b0;
      packet_q       <= '0;
      trunc_valid_q  <= 1'b0;
      trunc_q        <= '0;
    end else begin
      if (packet_take_i) packet_valid_q <= 1'b0;
      if (fail_set || cut_set) begin
        packet_valid_q <= 1'b1;
        packet_q.kind  <= cut_set ? RecordCut : RecordRouteFail;
        packet_q.port  <= cut_set ? out_port : PortIndex;
        packet_q.vc    <= cut_set ? cand_vc_q[cand_q] : Vc;
        packet_q.epoch <= '0;
        packet_q.tag   <= redecode_i || cut_set ? info_q.tag : header_i.tag;
        packet_q.src   <= redecode_i || cut_set ? info_q.src : header_i.src;
        packet_q.dst   <= redecode_i || cut_set ? info_q.dst : header_i.dst;
      end

      if (trunc_take_i) trunc_valid_q <= 1'b0;
      if (trunc_set) begin
        trunc_valid_q <= 1'b1;
        trunc_q <= '{
            kind: RecordTruncation,
            port: PortIndex,
            vc: Vc,
            epoch: '0,
            tag: open_tag_q,
            src: open_src_q,
            dst: open_dst_q
        };
      end
    end
  end

  assign packet_record_o = '{valid: packet_valid_q, record: packet_q};
  assign trunc_record_o  = '{valid: trunc_valid_q, record: trunc_q};

  // A second packet record cannot wait behind the first, so the next head waits instead
  assign decode_ok_o     = !packet_valid_q && !cut;

  assign busy_o          = (state_q != VcIdle) || poison_q;
  assign poison_o        = poison_q || trunc_valid_q;

  // STATE

  // A head queued behind a tail is decoded in the cycle that tail is read, so a decode
  // also ends the packet in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= VcIdle;
      cand_valid_q <= '0;
      cand_port_q  <= '0;
      equal_q      <= 1'b0;
      pref_q       <= 1'b0;
      cand_q       <= 1'b0;
      cand_vc_q    <= '0;
      age_q        <= '0;
      head_read_q  <= 1'b0;
      head_sent_q  <= 1'b0;
      closing_q    <= 1'b0;
      first_q      <= 1'b0;
      second_q     <= 1'b0;
      stale_q      <= 1'b0;
      rerouted_q   <= 1'b0;
      info_q       <= '0;
      cand_known_q <= '0;
    end else if (decode_i) begin
      for (int unsigned c = 0; c < 2; c++) cand_known_q[c] <= up[route_i.cand_port[c]];
      state_q      <= sink ? VcSink : VcWait;
      cand_valid_q <= route_i.cand_valid;
      cand_port_q  <= route_i.cand_port;
      equal_q      <= route_i.equal;
      pref_q       <= pref_i;
      cand_vc_q    <= cand_vc;
      head_read_q  <= 1'b0;
      head_sent_q  <= 1'b0;
      closing_q    <= 1'b0;
      first_q      <= 1'b1;
      second_q     <= 1'b0;
      rerouted_q   <= redecode_i;
      if (redecode_i) begin
        stale_q      <= 1'b0;
        info_q.route <= route_i;
        info_q.epoch <= epoch_i.route;
      end else begin
        age_q   <= header_i.age;
        stale_q <= (header_i.epoch != epoch_i.active) && (header_i.epoch != epoch_i.target);
        info_q  <= header_i;
      end
    end else begin
      first_q  <= 1'b0;
      second_q <= first_q;

      // The next-hop routes were made from the words of the first cycle after decode, whose
      // port state the registered copy shows only now
      if (second_q) begin
        for (int unsigned c = 0; c < 2; c++) begin
          cand_known_q[c] <= cand_known_q[c] && up[cand_port_q[c]];
        end
      end

      if (granted) begin
        state_q <= VcActive;
        cand_q  <= va_grant_i.cand;
      end

      if (waiting && equal_q) pref_q <= pref_next;

      // A one-flit packet keeps its VC until the pins confirm its send, so an unsent
      // flit can rewind like the head of a longer worm
      if (read) begin
        head_read_q <= 1'b1;
        if (virtual_read || (front_tail_i && head_read_q)) state_q <= VcIdle;
        else if (front_tail_i) closing_q <= 1'b1;
      end

      if (closing_q && head_confirm_i && head_sent_i) begin
        state_q   <= VcIdle;
        closing_q <= 1'b0;
      end

      // The confirmation can belong to the packet before a head decoded behind its tail
      if (head_confirm_i && head_sent_i && head_read_q && (state_q == VcActive)) begin
        head_sent_q <= 1'b1;
      end

      if (drop_i && front_tail_i) state_q <= VcIdle;
      if (sink_stop) state_q <= VcIdle;

      if (cut && !(read && (front_tail_i || virtual_read))) state_q <= VcSink;

      // A head of neither active nor target is routed again from the own word, as at decode
      if (rewind_o || retreat) begin
        state_q     <= VcWait;
        head_read_q <= 1'b0;
        head_sent_q <= 1'b0;
        closing_q   <= 1'b0;
        stale_q     <= (info_q.epoch != epoch_i.active) && (info_q.epoch != epoch_i.target);
      end

      // Age counts the cycles the head lost in allocation
      if ((state_q == VcWait || state_q == VcActive) && !head_read_q && !read && !first_q &&
          (age_q != AgeMax)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // The head of a re-route keeps its place in the age order, and the stored route
  // fields follow the new route
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_route_q <= '0;
      next_epoch_q <= '0;
    end else if (next_route_valid_i) begin
      next_route_q <= next_route_i;
      next_epoch_q <= next_epoch_i;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  DecodeWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_i && !redecode_i |-> state_q == VcIdle || (read && front_tail_i) ||
      (closing_q && head_sent_i));

  RedecodeWhenWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redecode_i |-> decode_i && state_q == VcWait && !va_grant_i.valid);

  GrantWhenWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) va_grant_i.valid |-> state_q == VcWait);

  ReadWhenActive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read |-> active && (unread_i != '0 || poison_current));

  StrayReadFindsWaitingHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray_o |-> state_q == VcWait);

  DropWhenSinking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_i |-> state_q == VcSink && unread_i != '0);

  RouteReadyForRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !first_q);

  RequestOnlyCandidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa_req_o.valid |-> cand_valid_q[active ? cand : pref]);

  HeadWaitsAtFront :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |-> unread_i != '0);

  NoRequestDuringReroute :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reroute_req_o |-> !va_req_o.valid);

  RequestOnlyUpPorts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      va_req_o.valid |-> up[va_req_o.cand_port[va_req_o.pref]] && open[va_req_o.cand_port[va_req_o.pref]]);

  PoisonOnlyAfterLinkDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !poison_q ##1 poison_q |-> $past(
      link_drop_i
  ));

  TruncationOnlyAfterLinkDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !trunc_valid_q ##1 trunc_valid_q |-> $past(
      drop_seen_q
  ));

  PacketRecordHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      packet_valid_q && !packet_take_i |=> packet_valid_q && $stable(
      packet_q
  ));

  TruncRecordHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trunc_valid_q && !trunc_take_i |=> trunc_valid_q && $stable(
      trunc_q
  ));

  PacketRecordSlotFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_set || cut_set |-> !packet_valid_q || packet_take_i);

  TruncRecordSlotFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trunc_set |-> !trunc_valid_q || trunc_take_i);

  PacketTakeOnlyOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_take_i |-> packet_valid_q);

  TruncTakeOnlyOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trunc_take_i |-> trunc_valid_q);

  PoisonedTailWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) virtual_read |-> poison_current);


  DecodeHasHead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_head |-> heads_q != '0 || arrive_head);

  NoArrivalWhilePoisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) poison_q |-> !arrive_i);

  for (genvar c = 0; c < 2; c++) begin : g_next_check
    NoRequestToFailedNextHop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        va_req_o.valid && va_req_o.cand_valid[c] && !first_q && !rerouted_q &&
        (epoch_i.phase != EpochIdle) |-> !next_route_q[c].sink);
  end

  // A failing next hop sends a head to a re-route only outside idle and only once here,
  // so any other re-route of a head with a current epoch has every candidate port down
  logic [1:0] cand_port_down;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      cand_port_down[c] = cand_valid_q[c] &&
          !(up[cand_port_q[c]] && open[cand_port_q[c]] && cand_known_q[c]);
    end
  end

  FailureReroutesOnce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reroute_req_o && !stale_q && (rerouted_q || epoch_i.phase == EpochIdle) |->
      cand_port_down == cand_valid_q);

  FirstRequestOnlyInIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      va_req_o.valid && first_q && !rerouted_q |-> epoch_i.phase == EpochIdle);

  // The read of a one-flit packet is confirmed in the next cycle, sent or rewound
  ClosingConfirmedNext :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      closing_q |-> state_q == VcActive && head_read_q && !head_sent_q && head_confirm_i);

  ClosingNoRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closing_q |-> !sa_req_o.valid && !read_i);

  ClosingEndsInOneCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closing_q |=> !closing_q);

  HeadHasCandidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VcWait || state_q == VcActive |-> cand_valid_q != '0);

  SentAfterRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_sent_q |-> head_read_q);

  WaitingHeadUnread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VcWait |-> !head_read_q && !head_sent_q && !closing_q);

  FirstCycleAfterDecode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_q |-> state_q == VcWait || state_q == VcSink);

  // Drain progress steps: once labels are stable a waiting head asks for a VC or a
  // re-route in every cycle after its first, and it stops waiting only when granted
  // or re-routed
  NoSilentWait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting && !first_q && epoch_i.phase != EpochLabeling |-> va_req_o.valid || reroute_req_o);

  StaleReturnReroutes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rewind_o || retreat) && (info_q.epoch != epoch_i.active) &&
      (info_q.epoch != epoch_i.target) |=> reroute_req_o);

  // A head whose epoch was neither active nor target at its decode is granted only after
  // a re-route
  logic decoded_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_stale_q <= 1'b0;
    end else if (decode_i) begin
      decoded_stale_q <= !redecode_i && (header_i.epoch != epoch_i.active) &&
          (header_i.epoch != epoch_i.target);
    end
  end

  StaleHeadNeverHonored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) va_grant_i.valid |-> !decoded_stale_q);

  CutRecordOnlyWhenSinking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_set |=> state_q == VcSink);

  WaitEndsByGrantOrReroute :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VcWait && !va_grant_i.valid && !redecode_i |=> state_q == VcWait);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
