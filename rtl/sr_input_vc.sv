// Control of one input VC from head decode to the tail read.
module sr_input_vc
  import sr_pkg::*;
#(
    parameter  sr_cfg_t                   Cfg        = SrCfg3d,
    parameter  logic        [VcWidth-1:0] Vc         = '0,
    localparam int unsigned               CountWidth = $clog2(Cfg.BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Head decode
    input  logic                     decode_i,
    input  sr_route_t                route_i,
    input  logic      [AgeWidth-1:0] age_i,
    input  logic                     pref_i,
    output logic                     idle_o,
    output logic                     sink_o,

    // Next-hop routes, one cycle after decode
    input logic            next_route_valid_i,
    input sr_route_t [1:0] next_route_i,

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
    output logic      [ VcWidth-1:0] out_vc_o,
    output sr_route_t                out_route_o,
    output logic      [AgeWidth-1:0] age_o
);

  typedef enum logic [1:0] {
    VcIdle,
    VcWait,    // waiting for an output VC
    VcActive,  // output VC held until the tail is read
    VcSink
  } state_e;

  state_e                                state_q;
  logic      [         1:0]              cand_valid_q;
  sr_port_t  [         1:0]              cand_port_q;
  logic                                  equal_q;
  logic                                  pref_q;
  logic                                  cand_q;
  logic      [         1:0][VcWidth-1:0] cand_vc_q;
  sr_route_t [         1:0]              next_route_q;
  logic      [AgeWidth-1:0]              age_q;
  logic                                  head_sent_q;
  logic                                  first_q;  // first cycle after decode

  // DECODE

  logic                                  sink;
  logic      [         1:0][VcWidth-1:0] cand_vc;

  assign sink = route_i.sink || (route_i.cand_valid == '0);

  // The suspect flag only feeds the next-hop routes
  logic unused_suspect;
  assign unused_suspect = route_i.suspect;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      cand_vc[c] = {
        Vc[VcWidth-1], vc_of(Cfg.NumDims, route_i.plane, route_i.net, route_i.cand_port[c])
      };
    end
  end

  // REQUESTS

  logic granted;
  logic active;
  logic waiting;
  logic cand;
  logic more;

  // The VC allocator grant is registered, so a head granted last cycle is active now
  assign granted = (state_q == VcWait) && va_grant_i.valid;
  assign active  = (state_q == VcActive) || granted;
  assign waiting = (state_q == VcWait) && !va_grant_i.valid;
  assign cand    = (state_q == VcActive) ? cand_q : va_grant_i.cand;

  // Another flit of the worm exists beyond the one read this cycle
  always_comb begin
    if (read_i) begin
      more = !front_tail_i && ((unread_i > CountWidth'(1)) ||
                               ((unread_i == CountWidth'(1)) && incoming_i));
    end else begin
      more = (unread_i != '0) || incoming_i;
    end
  end

  always_comb begin
    va_req_o.valid      = waiting;
    va_req_o.equal      = equal_q;
    va_req_o.pref       = pref_q;
    va_req_o.cand_valid = cand_valid_q;
    va_req_o.cand_port  = cand_port_q;
    va_req_o.cand_vc    = cand_vc_q;
    va_req_o.age        = age_q;
  end

  always_comb begin
    sa_req_o.valid = waiting || (active && more);
    sa_req_o.spec  = !active;
    sa_req_o.port  = cand_port_q[active ? cand : pref_q];
    sa_req_o.vc    = cand_vc_q[active ? cand : pref_q];
    sa_req_o.age   = age_q;
  end

  assign idle_o      = (state_q == VcIdle);
  assign sink_o      = (state_q == VcSink);
  assign out_vc_o    = cand_vc_q[cand];
  assign out_route_o = next_route_q[cand];
  assign age_o       = age_q;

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
      head_sent_q  <= 1'b0;
      first_q      <= 1'b0;
    end else if (decode_i) begin
      state_q      <= sink ? VcSink : VcWait;
      cand_valid_q <= route_i.cand_valid;
      cand_port_q  <= route_i.cand_port;
      equal_q      <= route_i.equal;
      pref_q       <= pref_i;
      cand_vc_q    <= cand_vc;
      age_q        <= age_i;
      head_sent_q  <= 1'b0;
      first_q      <= 1'b1;
    end else begin
      first_q <= 1'b0;

      if (granted) begin
        state_q <= VcActive;
        cand_q  <= va_grant_i.cand;
      end

      if (read_i) begin
        head_sent_q <= 1'b1;
        if (front_tail_i) state_q <= VcIdle;
      end

      if (drop_i && front_tail_i) state_q <= VcIdle;

      // Age counts the cycles the head lost in allocation
      if ((state_q == VcWait || state_q == VcActive) && !head_sent_q && !read_i && !first_q &&
          (age_q != AgeMax)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_route_q <= '0;
    end else if (next_route_valid_i) begin
      next_route_q <= next_route_i;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  DecodeWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_i |-> state_q == VcIdle || (read_i && front_tail_i));

  GrantWhenWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) va_grant_i.valid |-> state_q == VcWait);

  ReadWhenActive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> active && unread_i != '0);

  DropWhenSinking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_i |-> state_q == VcSink && unread_i != '0);

  RouteReadyForRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !first_q);

  RequestOnlyCandidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa_req_o.valid |-> cand_valid_q[active ? cand : pref_q]);

  HeadWaitsAtFront :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |-> unread_i != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
