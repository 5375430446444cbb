// Formal harness of one network output port against a modeled allocator and receiver.
module fv_output_port
  import sr_pkg::*;
#(
    parameter  int unsigned BufDepth = 32,
    localparam sr_cfg_t     Cfg      = '{
        NumDims: 3,
        BufDepth: BufDepth,
        ReservedPerVc: 2,
        LinkLatency: 2,
        LinkSkew: 1,
        EjectDepth: 4,
        RecordDepth: 16,
        RefreshPeriod: 64
    },
    localparam int unsigned Reserved = Cfg.ReservedPerVc,
    localparam int unsigned PoolSize = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  link_up_i,
    input logic                  grant_valid_i,  // allocator's choice for the next cycle
    input logic [   VcWidth-1:0] grant_vc_i,
    input logic [    NumVcs-1:0] alloc_i,
    input logic                  head_i,
    input logic                  tail_i,
    input logic [    NumVcs-1:0] drain_i,        // receiver frees one flit of the VC
    input logic                  record_ready_i
);

  typedef logic [5:0] count_t;

  sr_flit_t       flit;
  sr_credit_t     credit;
  sr_flit_t       xbar_flit;
  sr_xbar_sel_t   sel_q;
  logic           [NumVcs-1:0] alloc_q;
  logic           [NumVcs-1:0] ovc_free;
  logic           [NumVcs-1:0] ovc_credit;
  sr_record_req_t record;

  sr_output_port #(
      .Cfg      (Cfg),
      .PortIndex(sr_port_t'(1))
  ) u_output_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_up_i     (link_up_i),
      .credit_i      (credit),
      .flit_o        (flit),
      .xbar_flit_i   (xbar_flit),
      .sel_i         (sel_q),
      .alloc_i       (alloc_q),
      .ovc_free_o    (ovc_free),
      .ovc_credit_o  (ovc_credit),
      .record_o      (record),
      .record_ready_i(record_ready_i)
  );

  // Reset in the first cycle only, so the proof starts from the reset state
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // ALLOCATOR

  // Grants and allocations follow the port's own free and credit outputs, one cycle later
  logic [NumVcs-1:0] held_q;

  always_comb begin
    assume (!grant_valid_i || (ovc_credit[grant_vc_i] && (held_q[grant_vc_i] || alloc_q[grant_vc_i])));
    assume ((alloc_i & ~ovc_free) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q   <= '0;
      alloc_q <= '0;
      held_q  <= '0;
    end else begin
      sel_q.valid   <= grant_valid_i;
      sel_q.vc      <= grant_vc_i;
      sel_q.in_port <= sr_port_t'(2);
      alloc_q       <= alloc_i;
      held_q        <= ~ovc_free & ~alloc_q;
    end
  end

  always_comb begin
    xbar_flit       = '0;
    xbar_flit.valid = sel_q.valid;
    xbar_flit.vc    = sel_q.vc;
    xbar_flit.head  = head_i;
    xbar_flit.tail  = tail_i;
  end

  // RECEIVER

  // Flits from before a link drop stay in the buffer and leave without a credit
  count_t [NumVcs-1:0] held_flits_q;
  count_t [NumVcs-1:0] stale_q;
  logic   [NumVcs-1:0] arrived_q;
  logic                pool_touched_q;
  sr_credit_t          credit_q;
  logic   [NumVcs-1:0] arrive;
  logic   [NumVcs-1:0] leave;
  logic                one_leave;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      arrive[v] = flit.valid && link_up_i && (flit.vc == VcWidth'(v));
      leave[v]  = drain_i[v] && (held_flits_q[v] != '0);
    end
    one_leave = (drain_i & (drain_i - 1'b1)) == '0;
  end

  always_comb assume (one_leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_flits_q   <= '0;
      stale_q        <= '0;
      arrived_q      <= '0;
      pool_touched_q <= 1'b0;
      credit_q       <= '0;
    end else begin
      credit_q <= '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        held_flits_q[v] <= held_flits_q[v] + count_t'(arrive[v]) - count_t'(leave[v]);
        if (!link_up_i) begin
          stale_q[v] <= held_flits_q[v] - count_t'(leave[v]);
        end else if (leave[v] && (stale_q[v] != '0)) begin
          stale_q[v] <= stale_q[v] - 1'b1;
        end else if (leave[v]) begin
          credit_q.valid <= 1'b1;
          credit_q.vc    <= VcWidth'(v);
        end
        if (!link_up_i) arrived_q[v] <= 1'b0;
        else if (arrive[v]) arrived_q[v] <= 1'b1;
        credit_q.init[v] <= link_up_i && (held_flits_q[v] == '0) && !arrived_q[v] && !arrive[v];
        if (!link_up_i) pool_touched_q <= 1'b0;
        else if (arrive[v] && (held_flits_q[v] >= count_t'(Reserved))) pool_touched_q <= 1'b1;
      end
      credit_q.init[NumVcs] <= link_up_i && !pool_touched_q && (held_flits_q[0] <= count_t'(Reserved)) &&
          (held_flits_q[1] <= count_t'(Reserved)) && (held_flits_q[2] <= count_t'(Reserved)) &&
          (held_flits_q[3] <= count_t'(Reserved)) && (arrive == '0);
    end
  end

  // Nothing reaches the sender while its link is down
  always_comb begin
    credit = credit_q;
    if (!link_up_i) credit = '0;
  end

  // PROPERTIES

  // Largest pool share the rule allows: a VC at share s takes another slot only while
  // s < 2 * (PoolSize - pool in use), and its own share is part of the pool in use
  function automatic int unsigned largest_share();
    int unsigned share;
    share = 0;
    while (share < 2 * (PoolSize - share)) share++;
    return share;
  endfunction

  localparam int unsigned ShareMax = largest_share();

  // The sum is an int because four 6-bit counts can wrap a 6-bit total
  logic buffer_ok;
  int   pool_in_use;

  always_comb begin
    buffer_ok   = 1'b1;
    pool_in_use = 0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (held_flits_q[v] > count_t'(Reserved)) begin
        pool_in_use += int'(held_flits_q[v]) - int'(Reserved);
        if (held_flits_q[v] - count_t'(Reserved) > count_t'(ShareMax)) buffer_ok = 1'b0;
      end
    end
    if (pool_in_use > int'(PoolSize)) buffer_ok = 1'b0;
  end

  // The receiver's buffer is never overrun, and no VC holds more than its pool share
  ReceiverNeverOverrun :
  assert property (@(posedge clk_i) !rst_ni || buffer_ok);

  // No flit leaves while the link is down, nor in the cycle after it comes back
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= 1'b0;
    else link_up_q <= link_up_i;
  end

  NoFlitWhileDown :
  assert property (@(posedge clk_i) !rst_ni || !flit.valid || link_up_q);

  // SENDER INVARIANTS

  // These restate assertions of the port itself, so that k-induction can start from
  // any state that satisfies them. The port's own copies are left out of the proof
  // because they are compiled only for simulation.
  localparam int unsigned ShareScale = 2;

  typedef logic [4:0] sender_count_t;

  sender_count_t [NumVcs-1:0] out;
  logic          [NumVcs-1:0] ready;
  logic          [NumVcs-1:0] init_taken;
  logic                       pool_ready;
  logic                       pool_init_pending;
  sender_count_t              pool_used;
  logic          [       6:0] share        [NumVcs];
  logic                       credit_valid;
  logic          [VcWidth-1:0] credit_vc;

  assign ready        = u_output_port.ready_q;
  assign init_taken   = u_output_port.credit_init_q[NumVcs-1:0];
  assign pool_ready   = u_output_port.pool_ready_q;
  assign pool_used    = sender_count_t'(u_output_port.pool_used_q);
  assign credit_valid = u_output_port.credit_valid_q;
  assign credit_vc    = u_output_port.credit_vc_q;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      out[v]   = sender_count_t'(u_output_port.out_q[v]);
      share[v] = 7'(u_output_port.share_q[v]);
    end
    pool_init_pending = u_output_port.credit_init_q[NumVcs] || credit_q.init[NumVcs];
  end

  logic sender_ok;
  int   pool_sum;

  always_comb begin
    sender_ok = 1'b1;
    pool_sum  = 0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (out[v] > sender_count_t'(Reserved)) pool_sum += int'(out[v]) - int'(Reserved);
      if (int'(out[v]) > int'(Reserved + ShareMax)) sender_ok = 1'b0;
      if (!ready[v] && (out[v] != '0)) sender_ok = 1'b0;
      if (int'(share[v]) != ((out[v] > sender_count_t'(Reserved)) ? int'(out[v]) - int'(Reserved) : 0) +
          int'(ShareScale) * int'(pool_used)) begin
        sender_ok = 1'b0;
      end
    end
    if (int'(pool_used) != pool_sum) sender_ok = 1'b0;
    if (int'(pool_used) > int'(PoolSize)) sender_ok = 1'b0;
    if (!pool_ready && (pool_used != '0)) sender_ok = 1'b0;
    if (!link_up_q && ((out != '0) || (ready != '0) || pool_ready)) sender_ok = 1'b0;
    if (!link_up_q && (credit_valid || (u_output_port.credit_init_q != '0))) sender_ok = 1'b0;
    if (flit.valid && !link_up_q) sender_ok = 1'b0;
    if (u_output_port.link_up_q != link_up_q) sender_ok = 1'b0;
  end

  SenderCountsConsistent :
  assert property (@(posedge clk_i) !rst_ni || sender_ok);

  // The grant in the select register passed the credit rule on the counts it now meets
  logic   grant_ok;
  count_t grant_out;

  always_comb begin
    grant_out = count_t'(out[sel_q.vc]);
    grant_ok  = !sel_q.valid || !link_up_q || (ready[sel_q.vc] && ((grant_out < count_t'(Reserved)) ||
        (pool_ready && (int'(grant_out) - int'(Reserved) < int'(ShareScale) * (int'(PoolSize) - int'(pool_used))))));
  end

  SentWithCredit :
  assert property (@(posedge clk_i) !rst_ni || grant_ok);

  // LINK INVARIANTS

  // While the link is up, every flit counted by the sender is on the pins, in the
  // receiver's buffer as a new flit, or on its way back as a credit
  logic   link_ok;
  count_t expected;

  always_comb begin
    link_ok = 1'b1;
    if (!link_up_q && (credit_q.valid || (credit_q.init != '0))) link_ok = 1'b0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      expected = held_flits_q[v] - stale_q[v] + count_t'(flit.valid && (flit.vc == VcWidth'(v))) +
          count_t'(credit_q.valid && (credit_q.vc == VcWidth'(v))) +
          count_t'(credit_valid && (credit_vc == VcWidth'(v)));
      if (stale_q[v] > held_flits_q[v]) link_ok = 1'b0;
      if (!link_up_q && (stale_q[v] != held_flits_q[v])) link_ok = 1'b0;
      if (link_up_q && (count_t'(out[v]) != expected)) link_ok = 1'b0;
      if ((stale_q[v] != '0) && (ready[v] || init_taken[v] || credit_q.init[v])) link_ok = 1'b0;
      if ((stale_q[v] != '0) && (pool_ready || pool_init_pending) &&
          (held_flits_q[v] > count_t'(Reserved))) begin
        link_ok = 1'b0;
      end
    end
  end

  CountsMatchLink :
  assert property (@(posedge clk_i) !rst_ni || link_ok);

  // CREDIT COUNTERS

  // A returned credit always finds a flit outstanding, and no counter passes its limit
  logic counters_ok;

  always_comb begin
    counters_ok = 1'b1;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (credit_valid && (credit_vc == VcWidth'(v)) && (out[v] == '0)) counters_ok = 1'b0;
    end
  end

  NoCreditUnderflow :
  assert property (@(posedge clk_i) !rst_ni || counters_ok);

endmodule
