// Formal harness of one input VC in draining, with modeled re-route unit and VC allocator.
module fv_drain
  import sr_pkg::*;
#(
    parameter  int unsigned RerouteBound = 12,  // re-route unit answers within this many cycles
    parameter  int unsigned GrantBound   = 16,  // allocator grants a request up this long
    parameter  int unsigned DrainBound   = RerouteBound + GrantBound,
    localparam sr_cfg_t     Cfg          = SrCfg3d,
    localparam int unsigned NumPorts     = 2 * Cfg.NumDims + 1,
    localparam int unsigned CountWidth   = $clog2(Cfg.BufDepth + 1),
    localparam logic [1:0]  StateWait    = 2'd1,  // VcWait of the input VC
    localparam logic [1:0]  StateActive  = 2'd2,  // VcActive of the input VC
    localparam logic [1:0]  StateSink    = 2'd3   // VcSink of the input VC
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_epoch_state_t                            epoch_i,
    input logic            [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic            [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,
    input logic            [NumPorts-1:0]             port_up_i,
    input logic            [NumPorts-1:0]             port_open_i,

    input logic       arrive_i,
    input logic       arrive_head_i,
    input logic       arrive_tail_i,
    input sr_header_t arrive_header_i,
    input logic       link_drop_i,

    input logic       decode_i,
    input logic       redecode_i,
    input sr_route_t  route_i,
    input sr_header_t header_i,
    input logic       pref_i,

    input sr_route_t [1:0] next_route_i,
    input sr_epoch_t [1:0] next_epoch_i,

    input logic [CountWidth-1:0] unread_i,
    input logic                  incoming_i,
    input logic                  front_tail_i,

    input sr_va_grant_t va_grant_i,
    input logic         read_i,
    input logic         drop_i,
    input logic         head_confirm_i,
    input logic         head_sent_i,
    input logic         packet_take_i,
    input logic         trunc_take_i
);

  logic           idle;
  logic           sink;
  logic           decode_ok;
  sr_va_req_t     va_req;
  sr_sa_req_t     sa_req;
  logic           poison_tail;
  logic           stray;
  logic           [VcWidth-1:0] out_vc;
  sr_route_t      out_route;
  sr_epoch_t      out_epoch;
  logic           [AgeWidth-1:0] age;
  logic           rewind;
  logic           retreat;
  logic           closing;
  logic           reroute_req;
  sr_header_t     info;
  sr_record_req_t packet_record;
  sr_record_req_t trunc_record;
  logic           busy;
  logic           poison;
  logic           next_route_valid_q;

  sr_input_vc #(
      .Cfg      (Cfg),
      .PortIndex(sr_port_t'(1)),
      .Vc       (VcWidth'(1))
  ) u_vc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .epoch_i           (epoch_i),
      .ovc_free_i        (ovc_free_i),
      .ovc_credit_i      (ovc_credit_i),
      .port_up_i         (port_up_i),
      .port_open_i       (port_open_i),
      .arrive_i          (arrive_i),
      .arrive_head_i     (arrive_head_i),
      .arrive_tail_i     (arrive_tail_i),
      .arrive_header_i   (arrive_header_i),
      .link_drop_i       (link_drop_i),
      .decode_i          (decode_i),
      .redecode_i        (redecode_i),
      .route_i           (route_i),
      .header_i          (header_i),
      .pref_i            (pref_i),
      .idle_o            (idle),
      .sink_o            (sink),
      .decode_ok_o       (decode_ok),
      .next_route_valid_i(next_route_valid_q),
      .next_route_i      (next_route_i),
      .next_epoch_i      (next_epoch_i),
      .unread_i          (unread_i),
      .incoming_i        (incoming_i),
      .front_tail_i      (front_tail_i),
      .va_req_o          (va_req),
      .va_grant_i        (va_grant_i),
      .sa_req_o          (sa_req),
      .read_i            (read_i),
      .drop_i            (drop_i),
      .poison_tail_o     (poison_tail),
      .stray_o           (stray),
      .out_vc_o          (out_vc),
      .out_route_o       (out_route),
      .out_epoch_o       (out_epoch),
      .age_o             (age),
      .head_confirm_i    (head_confirm_i),
      .head_sent_i       (head_sent_i),
      .rewind_o          (rewind),
      .retreat_o         (retreat),
      .closing_o         (closing),
      .reroute_req_o     (reroute_req),
      .info_o            (info),
      .packet_record_o   (packet_record),
      .packet_take_i     (packet_take_i),
      .trunc_record_o    (trunc_record),
      .trunc_take_i      (trunc_take_i),
      .busy_o            (busy),
      .poison_o          (poison)
  );

  // Reset in the first cycle only, so the proof starts from the reset state
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // INPUT BUFFER

  // The buffer drives the VC as its own assertions require: decode of a free VC, a
  // re-route result only for the waiting head that asked for it, next-hop routes one
  // cycle after a decode, reads and drops only where the VC can take them
  logic             va_req_q;
  logic             sa_req_q;
  logic             read_q;
  logic       [1:0] cand_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_route_valid_q <= 1'b0;
      va_req_q           <= 1'b0;
      sa_req_q           <= 1'b0;
      read_q             <= 1'b0;
      cand_up_q          <= '0;
    end else begin
      next_route_valid_q <= decode_i;
      va_req_q           <= va_req.valid;
      sa_req_q           <= sa_req.valid;
      read_q             <= read_i;
      cand_up_q          <= va_req.cand_valid;
    end
  end

  always_comb begin
    assume (!decode_i || redecode_i || (decode_ok && !rewind));
    assume (!decode_i || redecode_i || idle || (read_i && front_tail_i) || (closing && head_sent_i));
    assume (!redecode_i || (decode_i && reroute_req && !va_grant_i.valid));
    assume (!va_grant_i.valid || (va_req_q && cand_up_q[va_grant_i.cand]));
    assume (!read_i || (sa_req_q && u_vc.active && !u_vc.first_q &&
                        ((unread_i != '0) || u_vc.poison_current)));
    assume (!drop_i || (sink && (unread_i != '0)));
    assume (!head_confirm_i || read_q);
    assume (!u_vc.waiting || (unread_i != '0));
    assume (!packet_take_i || packet_record.valid);
    assume (!trunc_take_i || trunc_record.valid);
    assume (!u_vc.poison_q || !arrive_i);
  end

  // DRAINING WINDOW

  // The window holds while the router drains one epoch. A port that falls is a local
  // trigger and sends the router back to labeling, so it ends the window too. The mask of
  // neighbors alive in the route epoch comes from the target's own word, which a draining
  // router keeps until a label change sends it back to labeling, so a change ends it too.
  sr_epoch_state_t                epoch_q;
  logic            [NumPorts-1:0] port_up_q;
  logic            [NumPorts-1:0] port_open_q;
  logic                           window_q;
  logic                           window;

  always_ff @(posedge clk_i) begin
    epoch_q     <= epoch_i;
    port_up_q   <= port_up_i;
    port_open_q <= port_open_i;
  end

  assign window = rst_ni && window_q && (epoch_i == epoch_q) && (epoch_i.phase == EpochDraining) &&
      ((port_up_q & ~port_up_i) == '0) && (port_open_q == port_open_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= 1'b0;
    else window_q <= (epoch_i.phase == EpochDraining);
  end

  // RE-ROUTE UNIT AND ALLOCATOR

  // Cycles a re-route request and a VC request have been up without an answer
  logic [7:0] reroute_wait_q;
  logic [7:0] grant_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reroute_wait_q <= '0;
      grant_wait_q   <= '0;
    end else begin
      if (!reroute_req || redecode_i || !window) reroute_wait_q <= '0;
      else if (reroute_wait_q != '1) reroute_wait_q <= reroute_wait_q + 1'b1;
      if (!va_req.valid || !window) grant_wait_q <= '0;
      else if (grant_wait_q != '1) grant_wait_q <= grant_wait_q + 1'b1;
    end
  end

  always_comb begin
    assume (!(window && reroute_req && (reroute_wait_q >= 8'(RerouteBound - 1))) || redecode_i);
    assume (!(window && va_req_q && (grant_wait_q >= 8'(GrantBound))) || va_grant_i.valid);
  end

  // PROPERTIES

  // Cycles the VC has held one head unallocated and not re-routed in the window
  logic [7:0] drain_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_wait_q <= '0;
    else if (!window || (u_vc.state_q != StateWait) || va_grant_i.valid || redecode_i) begin
      drain_wait_q <= '0;
    end else if (drain_wait_q != '1) begin
      drain_wait_q <= drain_wait_q + 1'b1;
    end
  end

  // Drain progress: a waiting head is allocated or re-routed within DrainBound cycles
  DrainWithinBound :
  assert property (@(posedge clk_i) !rst_ni || (drain_wait_q < 8'(DrainBound)));

  // A waiting head leaves the wait only by a grant or a re-route result
  logic waiting_q;
  logic left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      left_q    <= 1'b0;
    end else begin
      waiting_q <= (u_vc.state_q == StateWait);
      left_q    <= va_grant_i.valid || redecode_i;
    end
  end

  WaitEndsByGrantOrReroute :
  assert property (@(posedge clk_i) !rst_ni || !waiting_q || left_q || (u_vc.state_q == StateWait));

  // A waiting or allocated head always has a candidate, because a route without one is
  // sunk at decode
  HeadHasCandidate :
  assert property (@(posedge clk_i) !rst_ni || ((u_vc.state_q != StateWait) &&
      (u_vc.state_q != StateActive)) || (u_vc.cand_valid_q != '0));

  logic wait_clean;
  logic close_clean;
  logic first_clean;

  assign wait_clean = (u_vc.state_q != StateWait) ||
      (!u_vc.head_read_q && !u_vc.head_sent_q && !u_vc.closing_q);
  assign close_clean = !u_vc.closing_q ||
      ((u_vc.state_q == StateActive) && u_vc.head_read_q && !u_vc.head_sent_q);
  assign first_clean = !u_vc.first_q || (u_vc.state_q == StateWait) || (u_vc.state_q == StateSink);

  SentAfterRead :
  assert property (@(posedge clk_i) !rst_ni || !u_vc.head_sent_q || u_vc.head_read_q);

  WaitingHeadUnread :
  assert property (@(posedge clk_i) !rst_ni || wait_clean);

  ClosingOnlyActive :
  assert property (@(posedge clk_i) !rst_ni || close_clean);

  FirstCycleAfterDecode :
  assert property (@(posedge clk_i) !rst_ni || first_clean);

  // Outside its first cycle a waiting head asks for a VC or for a re-route in every cycle
  NoSilentWait :
  assert property (@(posedge clk_i) !rst_ni || !u_vc.waiting || u_vc.first_q ||
      (epoch_i.phase == EpochLabeling) || va_req.valid || reroute_req);

endmodule
