// Network output port with the output register, credit counters and output VC state.
module sr_output_port
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d,
    parameter type flit_t = sr_flit_t,
    parameter type credit_t = sr_credit_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    link_up_i,
    input  credit_t credit_i,
    output flit_t   flit_o,

    input  sr_flit_t                  xbar_flit_i,
    input  sr_xbar_sel_t              sel_i,
    input  logic         [NumVcs-1:0] alloc_i,
    output logic         [NumVcs-1:0] ovc_free_o,
    output logic         [NumVcs-1:0] ovc_credit_o,

    output sr_record_req_t record_o,
    input  logic           record_ready_i
);

  // FAULT PATH

  assign record_o = '0;

  logic unused_record_ready;
  assign unused_record_ready = record_ready_i;


  localparam int unsigned PoolSize = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;
  localparam int unsigned MaxOut = Cfg.ReservedPerVc + PoolSize;
  localparam int unsigned CountWidth = $clog2(MaxOut + 1);
  localparam int unsigned PoolWidth = $clog2(PoolSize + 1);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PoolWidth-1:0] pool_t;

  localparam count_t Reserved = count_t'(Cfg.ReservedPerVc);
  localparam pool_t PoolFull = pool_t'(PoolSize);

  // OUTPUT REGISTER

  logic     link_up_q;
  logic     launch;
  logic     flit_valid_q;
  sr_flit_t flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= 1'b0;
    else link_up_q <= link_up_i;
  end

  // A flit granted while the link was down is dropped, because it must not reach the
  // pins after the link comes back up with counters that never charged it. The grant
  // itself is gated by the registered link state to keep the pin off the allocator path.
  assign launch = sel_i.valid && link_up_i && link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flit_valid_q <= 1'b0;
    else flit_valid_q <= launch;
  end

  always_ff @(posedge clk_i) begin
    if (sel_i.valid) flit_q <= xbar_flit_i;
  end

  always_comb begin
    flit_o       = flit_q;
    flit_o.valid = flit_valid_q;
  end

  // CREDIT INPUT REGISTER

  logic                       credit_valid_q;
  logic [        VcWidth-1:0] credit_vc_q;
  logic [CreditInitWidth-1:0] credit_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= 1'b0;
      credit_vc_q    <= '0;
      credit_init_q  <= '0;
    end else if (!link_up_i) begin
      credit_valid_q <= 1'b0;
      credit_vc_q    <= '0;
      credit_init_q  <= '0;
    end else begin
      credit_valid_q <= credit_i.valid;
      credit_vc_q    <= credit_i.vc;
      credit_init_q  <= credit_i.init;
    end
  end

  // CREDIT COUNTERS

  count_t [NumVcs-1:0] out_q;
  count_t [NumVcs-1:0] out_d;
  logic   [NumVcs-1:0] ready_q;
  logic   [NumVcs-1:0] ready_d;
  logic                pool_ready_q;
  logic                pool_ready_d;
  pool_t               pool_used_q;  // sum over VCs of max(0, out - reserved)
  pool_t               pool_used_d;
  logic   [NumVcs-1:0] sent;
  logic   [NumVcs-1:0] credited;

  logic                pool_take;
  logic                pool_give;

  always_comb begin
    pool_take = 1'b0;
    pool_give = 1'b0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      // A VC whose counts were cleared by a drop charges nothing for a grant made before it
      sent[v] = sel_i.valid && (sel_i.vc == VcWidth'(v)) && ready_q[v];
      credited[v] = credit_valid_q && (credit_vc_q == VcWidth'(v));
      out_d[v] = out_q[v] + count_t'(sent[v]) - count_t'(credited[v]);
      if (sent[v] && !credited[v] && (out_q[v] >= Reserved)) pool_take = 1'b1;
      if (credited[v] && !sent[v] && (out_q[v] > Reserved)) pool_give = 1'b1;
    end
    pool_used_d = pool_used_q + pool_t'(pool_take) - pool_t'(pool_give);

    // Init bits are absolute, so a bit that finds its counter already running is dropped
    ready_d = ready_q | credit_init_q[NumVcs-1:0];
    pool_ready_d = pool_ready_q | credit_init_q[NumVcs];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q        <= '0;
      ready_q      <= '0;
      pool_ready_q <= 1'b0;
      pool_used_q  <= '0;
    end else if (!link_up_i) begin
      out_q        <= '0;
      ready_q      <= '0;
      pool_ready_q <= 1'b0;
      pool_used_q  <= '0;
    end else begin
      out_q        <= out_d;
      ready_q      <= ready_d;
      pool_ready_q <= pool_ready_d;
      pool_used_q  <= pool_used_d;
    end
  end

  // Credit is judged on the next-state counts, so the flit named by the registered grant
  // is already charged and a credit in the input register can be reused at once.
  // The compares are taken on the registered counts to keep adders off the allocator path.
  // A grant in the cycle the link falls is dropped at the output register.
  logic [NumVcs-1:0] reserved_free;
  logic              pool_free;
  logic              pool_open;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      reserved_free[v] = (out_q[v] < Reserved - 1'b1) ||
          ((out_q[v] == Reserved - 1'b1) && !(sent[v] && !credited[v])) ||
          ((out_q[v] == Reserved) && credited[v] && !sent[v]);
    end
    pool_free = (pool_used_q < PoolFull - 1'b1) ||
        ((pool_used_q == PoolFull - 1'b1) && !(pool_take && !pool_give)) ||
        ((pool_used_q == PoolFull) && pool_give && !pool_take);
    pool_open = pool_ready_d && pool_free;
    ovc_credit_o = {NumVcs{link_up_q}} & ready_d & (reserved_free | {NumVcs{pool_open}});
  end

  // OUTPUT VC STATE

  logic [NumVcs-1:0] busy_q;
  logic [NumVcs-1:0] release_vc;

  // A tail releases its VC even when the link drop kept it off the pins
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      release_vc[v] = sel_i.valid && (sel_i.vc == VcWidth'(v)) && xbar_flit_i.tail;
    end
  end

  // A single-flit packet is allocated and released in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= '0;
    else busy_q <= (busy_q | alloc_i) & ~release_vc;
  end

  assign ovc_free_o = ~busy_q & ~alloc_i;

  // Only the assertions look at these select and flit fields
  logic unused_fields;
  assign unused_fields = ^{sel_i.in_port, xbar_flit_i.valid, xbar_flit_i.vc};

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  pool_t pool_sum;

  always_comb begin
    pool_sum = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (out_q[v] > Reserved) pool_sum += pool_t'(out_q[v] - Reserved);
    end
  end

  PoolMatchesCounts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_used_q == pool_sum);

  PoolInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_used_q <= PoolFull);

  PoolOnlyAfterInit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pool_ready_q |-> pool_used_q == '0);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
    CountInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[v] <= count_t'(MaxOut));

    CountOnlyAfterInit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_q[v] |-> out_q[v] == '0);

    NoCreditUnderflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credited[v] |-> out_q[v] != '0);

    // Checked on the registered counts, independent of the credit output logic
    SentWithCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (launch && (sel_i.vc == VcWidth'(v))) |-> ready_q[v] &&
        ((out_q[v] < Reserved) || (pool_ready_q && (pool_used_q < PoolFull))));

    AllocOnlyFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i[v] |-> !busy_q[v]);

    SendOnlyHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sent[v] |-> busy_q[v] || alloc_i[v]);
  end

  FlitMatchesSelect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_i.valid |->
      xbar_flit_i.valid && (xbar_flit_i.vc == sel_i.vc));

  NoFlitInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !flit_o.valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
