// Formal harness of one network output port against a modeled allocator and receiver.
module fv_output_port
  import sr_pkg::*;
#(
    parameter  int unsigned BufDepth = 16,  // reduced sizes keep the proof short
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

  logic   buffer_ok;
  count_t pool_in_use;

  always_comb begin
    buffer_ok   = 1'b1;
    pool_in_use = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (held_flits_q[v] > count_t'(Reserved)) begin
        pool_in_use += held_flits_q[v] - count_t'(Reserved);
        if (held_flits_q[v] - count_t'(Reserved) > count_t'(ShareMax)) buffer_ok = 1'b0;
      end
    end
    if (pool_in_use > count_t'(PoolSize)) buffer_ok = 1'b0;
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

endmodule
