module sr_tb_link
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
) (
    input logic clk_i,
    input logic rst_a_ni,  // reset of the router at each end
    input logic rst_b_ni,

    input  logic         up_a_i,
    input  sr_flit_t     flit_a_i,
    input  sr_credit_t   credit_a_i,
    input  sr_sideband_t sideband_a_i,
    output sr_flit_t     flit_a_o,
    output sr_credit_t   credit_a_o,
    output sr_sideband_t sideband_a_o,

    input  logic         up_b_i,
    input  sr_flit_t     flit_b_i,
    input  sr_credit_t   credit_b_i,
    input  sr_sideband_t sideband_b_i,
    output sr_flit_t     flit_b_o,
    output sr_credit_t   credit_b_o,
    output sr_sideband_t sideband_b_o
);

  localparam int unsigned Latency = Cfg.LinkLatency;
  localparam int unsigned PoolSlots = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;

  // DELAY LINES

  // Index 0 carries A to B, index 1 carries B to A
  sr_flit_t     flit_line    [2][Latency];
  sr_credit_t   credit_line  [2][Latency];
  sr_sideband_t sideband_line[2][Latency];
  int unsigned  slot;
  int unsigned  slot_now;
  logic         both_up;

  assign both_up  = up_a_i && up_b_i;
  assign slot_now = slot % Latency;

  // A drop at either end empties the wire, so nothing sent before a link
  // goes down is delivered after it comes back up.
  always_ff @(posedge clk_i) begin
    if (!both_up) begin
      for (int i = 0; i < int'(Latency); i++)
        for (int dir = 0; dir < 2; dir++) begin
          flit_line[dir][i].valid     <= 1'b0;
          credit_line[dir][i]         <= '0;
          sideband_line[dir][i].valid <= 1'b0;
        end
    end else begin
      flit_line[0][slot_now]     <= flit_a_i;
      credit_line[0][slot_now]   <= credit_a_i;
      sideband_line[0][slot_now] <= sideband_a_i;
      flit_line[1][slot_now]     <= flit_b_i;
      credit_line[1][slot_now]   <= credit_b_i;
      sideband_line[1][slot_now] <= sideband_b_i;
    end
    slot <= (slot_now + 1) % Latency;
  end

  // CREDIT HOLD

  // A held direction delivers each credit a drawn number of cycles late, in
  // order and at most one per cycle, as a receiver that keeps every flit that
  // much longer would. Credit-init bits pass unchanged. A hold is meant to
  // stay on to the end of the test, because credits still queued when it
  // ends are lost. While the hold is frozen no credit is delivered, and the
  // queue drains at one per cycle once it thaws.
  int         link_index;
  longint     hold_tick = 0;
  logic       hold_on  [2];   // index of the delay line, 1 for credits to end A
  sr_credit_t hold_out [2];
  sr_credit_t hold_queue[2][$];
  longint     hold_due  [2][$];

  initial begin
    link_index = sr_tb_pkg::sr_tb_hold::enroll($sformatf("%m"));
    hold_on = '{1'b0, 1'b0};
    hold_out = '{'0, '0};
  end

  always @(posedge clk_i) begin
    hold_tick <= hold_tick + 1;
    for (int dir = 0; dir < 2; dir++) begin
      bit held;
      held = sr_tb_pkg::sr_tb_hold::link == link_index && sr_tb_pkg::sr_tb_hold::to_a == (dir == 1);
      hold_on[dir] <= held;
      hold_out[dir] <= '0;
      if (!hold_on[dir] || !both_up) begin
        hold_queue[dir].delete();
        hold_due[dir].delete();
      end else begin
        if (credit_line[dir][slot_now].valid) begin
          sr_credit_t credit;
          credit = '0;
          credit.valid = 1'b1;
          credit.vc = credit_line[dir][slot_now].vc;
          hold_queue[dir].push_back(credit);
          hold_due[dir].push_back(hold_tick + longint'($urandom_range(sr_tb_pkg::sr_tb_hold::max_cycles,
                                                                      sr_tb_pkg::sr_tb_hold::min_cycles)));
        end
        if (hold_queue[dir].size() != 0 && hold_due[dir][0] <= hold_tick && !sr_tb_pkg::sr_tb_hold::frozen) begin
          hold_out[dir] <= hold_queue[dir].pop_front();
          void'(hold_due[dir].pop_front());
        end
      end
    end
  end

  // Delivery only to an end whose own link_up is high
  always_comb begin
    flit_b_o     = flit_line[0][slot_now];
    credit_b_o   = credit_line[0][slot_now];
    sideband_b_o = sideband_line[0][slot_now];
    flit_a_o     = flit_line[1][slot_now];
    credit_a_o   = credit_line[1][slot_now];
    sideband_a_o = sideband_line[1][slot_now];
    if (hold_on[0]) begin
      credit_b_o.valid = hold_out[0].valid;
      credit_b_o.vc    = hold_out[0].vc;
    end
    if (hold_on[1]) begin
      credit_a_o.valid = hold_out[1].valid;
      credit_a_o.vc    = hold_out[1].vc;
    end
    if (!up_b_i) begin
      flit_b_o.valid     = 1'b0;
      credit_b_o         = '0;
      sideband_b_o.valid = 1'b0;
    end
    if (!up_a_i) begin
      flit_a_o.valid     = 1'b0;
      credit_a_o         = '0;
      sideband_a_o.valid = 1'b0;
    end
  end

  // ROUTER RESET

  // The link controller holds link_up low at both ends while the router at
  // either end is in reset
  always @(posedge clk_i)
    if (!rst_a_ni || !rst_b_ni)
      `SR_CHECK(!up_a_i && !up_b_i, $sformatf("link %m: link_up high at end %s while a router on the link is in reset",
                                               up_a_i ? "A" : "B"));

  // CREDIT CHECK AT THE SENDER PINS

  // Flits sent less credits delivered, per VC, as the sender sees them at
  // its own pins. The sender registers credit_i, so its own count can only be
  // higher, and a flit that breaks this count breaks the sender's rule too.
  int unsigned outstanding[2][NumVcs];
  longint      sent_cycle [2][NumVcs][$];
  logic        vc_ready   [2][NumVcs];
  logic        pool_ready [2];

  function automatic int unsigned pool_in_use(int dir);
    int unsigned sum;
    sum = 0;
    for (int v = 0; v < int'(NumVcs); v++)
      if (outstanding[dir][v] > Cfg.ReservedPerVc) sum += outstanding[dir][v] - Cfg.ReservedPerVc;
    return sum;
  endfunction

  function automatic void sender_cycle(int dir, logic up, sr_flit_t flit, sr_credit_t credit);
    if (!up) begin
      for (int v = 0; v < int'(NumVcs); v++) begin
        outstanding[dir][v] = 0;
        vc_ready[dir][v] = 1'b0;
        sent_cycle[dir][v].delete();
      end
      pool_ready[dir] = 1'b0;
      return;
    end

    if (flit.valid) begin
      int v;
      v = int'(flit.vc);
      `SR_CHECK(vc_ready[dir][v], $sformatf("link %m end %s: flit on VC %0d before its credit-init",
                                             dir == 0 ? "A" : "B", v));
      // A VC takes a pool slot only while its own share is below twice the free pool
      `SR_CHECK(outstanding[dir][v] < Cfg.ReservedPerVc ||
                (pool_ready[dir] &&
                 outstanding[dir][v] - Cfg.ReservedPerVc < 2 * (PoolSlots - pool_in_use(dir))),
                $sformatf("link %m end %s: flit on VC %0d with %0d outstanding, pool %0d of %0d, pool init %0d",
                          dir == 0 ? "A" : "B", v, outstanding[dir][v], pool_in_use(dir),
                          PoolSlots, pool_ready[dir]));
      outstanding[dir][v]++;
      sent_cycle[dir][v].push_back(sr_tb_pkg::sr_tb_log::cycle);
      if (outstanding[dir][v] > sr_tb_pkg::sr_tb_log::max_outstanding)
        sr_tb_pkg::sr_tb_log::max_outstanding = outstanding[dir][v];
    end

    if (credit.valid) begin
      int v;
      v = int'(credit.vc);
      `SR_CHECK(outstanding[dir][v] > 0,
                $sformatf("link %m end %s: credit on VC %0d with no flit outstanding",
                          dir == 0 ? "A" : "B", v));
      outstanding[dir][v]--;
      if (sent_cycle[dir][v].size() != 0) begin
        longint loop;
        loop = sr_tb_pkg::sr_tb_log::cycle - sent_cycle[dir][v].pop_front();
        if (sr_tb_pkg::sr_tb_log::loop_min == 0 || loop < sr_tb_pkg::sr_tb_log::loop_min)
          sr_tb_pkg::sr_tb_log::loop_min = loop;
        if (loop > sr_tb_pkg::sr_tb_log::loop_max) sr_tb_pkg::sr_tb_log::loop_max = loop;
      end
    end

    // Init bits only count while nothing is outstanding on that VC
    for (int v = 0; v < int'(NumVcs); v++)
      if (credit.init[v] && outstanding[dir][v] == 0) vc_ready[dir][v] = 1'b1;
    if (credit.init[NumVcs]) pool_ready[dir] = 1'b1;
  endfunction

  // Sampled with the wire so that link_up and the pins belong to one cycle
  always @(posedge clk_i) begin
    sender_cycle(0, up_a_i, flit_a_i, credit_a_o);
    sender_cycle(1, up_b_i, flit_b_i, credit_b_o);
  end

endmodule
