module tb_mesh;
  import sr_pkg::*;
  import sr_ref_pkg::*;
  import sr_tb_pkg::*;

  parameter int unsigned NumDims = 3;
  parameter int unsigned Radix = 4;

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNodes = Radix ** NumDims;
  localparam int unsigned NumNetPorts = 2 * NumDims;

  // CLOCK, RESET AND CONTROL

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint cycle_budget = 100_000;
  bit     reset_request = 1'b1;
  bit     reset_held = 1'b0;
  longint reset_release = -1;        // cycle rst_ni rose last
  longint first_ready = -1;          // first cycle after reset with inject_ready_o high

  // Each router block starts from its own randomized copy of clk and rst_ni,
  // so the clock starts low to avoid a rising edge at time 0, and reset falls
  // at time 1 to give an asynchronous reset before the first rising edge.
  initial forever #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  sr_tb_env env;

  // Loop bound kept in a variable so the per-router loops are not unrolled
  int node_count;

  // MESH SIGNALS

  sr_flit_t       [NumNetPorts-1:0] flit_in      [NumNodes];
  sr_flit_t       [NumNetPorts-1:0] flit_out     [NumNodes];
  sr_credit_t     [NumNetPorts-1:0] credit_in    [NumNodes];
  sr_credit_t     [NumNetPorts-1:0] credit_out   [NumNodes];
  sr_sideband_t   [NumNetPorts-1:0] sideband_in  [NumNodes];
  sr_sideband_t   [NumNetPorts-1:0] sideband_out [NumNodes];
  logic           [NumNetPorts-1:0] link_up      [NumNodes] = '{default: '0};
  logic           [1:0]             inject_valid [NumNodes];
  logic           [1:0]             inject_ready [NumNodes];
  sr_local_flit_t [1:0]             inject_flit  [NumNodes];
  logic           [1:0]             eject_valid  [NumNodes];
  logic           [1:0]             eject_ready  [NumNodes];
  sr_local_flit_t [1:0]             eject_flit   [NumNodes];
  logic                             epoch_change [NumNodes];
  logic                             irq          [NumNodes];
  sr_apb_rsp_t                      apb_rsp      [NumNodes];

  sr_apb_req_t                      apb_req      [NumNodes];

  // Per end of every link: enabled and the cycle link_up rises
  bit     link_enable[NumNodes][NumNetPorts];
  longint link_rise  [NumNodes][NumNetPorts];
  bit     link_both  [NumNodes][NumNetPorts];   // both ends up, kept on the plus end

  // Scheduled link_up changes of single ends
  typedef struct {
    longint      at;
    int unsigned node;
    int unsigned port;
    bit          up;
  } link_event_t;
  link_event_t link_events[$];

  // Cut armed on one end: drop the link at the given flit. Mode 0 drops the
  // sender's end in the cycle the flit is on its pins, so it is never sent.
  // Mode k drops it k cycles after the flit was sent.
  bit          cut_armed [NumNodes][NumNetPorts];
  int unsigned cut_packet[NumNodes][NumNetPorts];
  int unsigned cut_index [NumNodes][NumNetPorts];
  int unsigned cut_mode  [NumNodes][NumNetPorts];
  int          cut_skew  [NumNodes][NumNetPorts];  // far end falls this much later, earlier when negative
  longint      cut_cycle [NumNodes][NumNetPorts];
  longint      last_cut_cycle = -1;

  // SINGLE ROUTER RESET

  typedef enum int {
    ApbIdle,        // no transfer around the reset
    ApbFirstRead,   // setup in the last reset cycle, ID read in the first cycle after
    ApbHeldWrite    // IRQ_ENABLE write whose access phase is held through the reset
  } reset_apb_e;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [31:0] IdValue = 32'h5352_0001;
  localparam logic [31:0] IrqEnableValue = 32'h9;

  logic        router_rst_n    [NumNodes];
  bit          router_reset    [NumNodes];     // rst_ni of this router alone held low
  bit          reset_before    [NumNodes];     // in reset at the previous falling edge
  longint      reset_at        [NumNodes];     // scheduled cycles, -1 when none
  longint      release_at      [NumNodes];
  reset_apb_e  reset_apb       [NumNodes];
  bit          apb_manual      [NumNodes];     // the reset scenario drives APB itself
  bit          poll_paused     [NumNodes];     // no agent polls, EPOCH has no value before the join
  bit          rejoin_wait     [NumNodes];
  longint      rejoin_run      [NumNodes];     // cycle of the first run after reset, from the EPOCH interrupt
  longint      change_low      [NumNodes];     // first cycle after release with epoch_change_o low
  int          first_offer     [NumNodes][2];  // packet offered in the first cycle after release
  int          first_take_id   [NumNodes][2];
  longint      first_take      [NumNodes][2];
  int          head_node       [int unsigned]; // router whose input last took the head of a packet
  int unsigned reset_lost      [$];            // packets inside the router or unseen on its links
  int unsigned reset_unseen    [$];
  int unsigned reset_skew = 12;                // link ends rise up to this many cycles after release
  longint      base_sent       [NumNodes][NumNetPorts];
  longint      base_received   [NumNodes][NumNetPorts];
  int unsigned base_records    [NumNodes][MaxPorts];

  // Flits seen at a removed router after its REMOVAL bit 1 was read set
  int     removal_node = -1;
  longint removal_seen = -1;
  int     removal_late_in = 0;
  int     removal_late_out = 0;
  int     removal_late_eject = 0;

  // Sideband words logged on chosen ports, and a removed router whose pins
  // must stay quiet once its completion was seen
  typedef struct {
    longint      cycle;
    int unsigned node;
    int unsigned port;
    sr_sb_word_t word;
  } word_entry_t;

  bit          word_log_on = 0;
  int unsigned word_log_node[$];
  int unsigned word_log_port[$];
  word_entry_t word_log[$];
  int          gone_node = -1;
  longint      gone_seen = -1;              // first cycle REMOVAL bit 1 was seen set

  // Flits on chosen output pins, the sideband words of one router, and every
  // record read by the agent
  typedef struct {
    longint      cycle;
    int unsigned node;
    int unsigned port;
    sr_flit_t    flit;
    bit          up;
  } pin_flit_t;

  typedef struct {
    int unsigned node;
    longint      cycle;
    logic [31:0] high;
    logic [31:0] low;
  } record_entry_t;

  bit            watch_on = 0;
  int unsigned   watch_node[$];
  int unsigned   watch_port[$];
  pin_flit_t     watched[$];
  int            word_node = -1;
  int unsigned   word_port = 0;
  sr_sb_word_t   last_word;                 // last word of word_node on any port
  longint        last_word_cycle = -1;
  sr_sb_word_t   port_words[$];             // its words on word_port
  longint        port_word_cycles[$];
  record_entry_t record_log[$];

  // MANAGEMENT AGENT STATE

  typedef enum int {
    OpWrite,
    OpRead,
    OpReadEpoch,
    OpReadCount,
    OpReadHigh,
    OpReadLow,
    OpReadIrq,
    OpReadRemoval
  } apb_op_e;

  typedef struct {
    apb_op_e     kind;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_op_t;

  apb_op_t     apb_ops      [NumNodes][$];
  int unsigned apb_phase    [NumNodes];        // 0 idle, 1 setup, 2 access
  logic [31:0] apb_rdata    [NumNodes];
  bit          apb_error    [NumNodes];
  bit          apb_ready    [NumNodes];
  logic [31:0] apb_value    [NumNodes];        // data of the last plain read
  bit          apb_value_error[NumNodes];
  logic [31:0] record_high  [NumNodes];
  int unsigned record_expect[NumNodes];
  int unsigned record_read  [NumNodes];
  logic [3:0]  irq_enabled  [NumNodes];
  bit          irq_before   [NumNodes];
  longint      irq_rise     [NumNodes];
  bit          irq_pending  [NumNodes];        // status read queued
  longint      epoch_irq    [NumNodes];        // cycle the EPOCH status bit was seen set, -1 when none
  sr_epoch_t   run_epoch    [NumNodes];
  longint      run_cycle    [NumNodes];
  int unsigned epoch_irqs   [NumNodes];
  bit          draining_seen = 0;
  bit          epoch_watch = 0;              // read EPOCH of every router as often as possible
  int unsigned reads_done   [NumNodes];
  bit          removed_irq  [NumNodes];
  bit          epoch_record [NumNodes][16];
  bit          mgmt_poll = 0;
  int unsigned poll_next = 0;
  longint      hot_until    [NumNodes];
  longint      last_poll    [NumNodes];
  bit          change_before[NumNodes];

  // Response flits ejected per router, and the two flits per 28-cycle credit
  // loop guaranteed to one VC, over windows of ten loops less one for alignment
  localparam int ResponseWindow = 10 * 28;
  localparam int ResponseFloor = 2 * 9;
  longint response_flits[NumNodes];
  longint window_base   [NumNodes];

  // Link flit counter for rate measurement
  int     count_node = -1;
  int     count_port = 0;
  longint count_start = 0;
  longint count_end = 0;
  longint count_flits = 0;
  longint count_first = -1;
  longint count_last = -1;
  longint count_head_gaps = 0;
  longint count_body_gaps = 0;
  longint count_heads = 0;           // heads in the window that follow a tail
  longint count_gap_min = -1;        // fewest idle cycles before such a head
  longint count_gap_max = -1;

  function automatic int unsigned coord_of(int unsigned node, int unsigned dim);
    return (node / (Radix ** dim)) % Radix;
  endfunction

  function automatic sr_coords_t node_coords(int unsigned node);
    sr_coords_t c;
    c = '0;
    for (int d = 0; d < int'(NumDims); d++) c[d] = sr_coord_t'(coord_of(node, d));
    return c;
  endfunction

  function automatic bit port_exists(int unsigned node, int unsigned index);
    int unsigned dim;
    dim = index / 2;
    if (index % 2 == 0) return coord_of(node, dim) + 1 < Radix;
    return coord_of(node, dim) > 0;
  endfunction

  function automatic int unsigned neighbor_of(int unsigned node, int unsigned index);
    int unsigned dim;
    dim = index / 2;
    return (index % 2 == 0) ? node + Radix ** dim : node - Radix ** dim;
  endfunction

  localparam sr_coords_t Extent = (NumDims == 4) ? {4{sr_coord_t'(Radix - 1)}} :
                                                   {4'd0, {3{sr_coord_t'(Radix - 1)}}};

  // ROUTERS AND LINKS

`ifdef SR_GATE_NODE
  localparam int GateNode = `SR_GATE_NODE;
`else
  localparam int GateNode = -1;
`endif

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    assign router_rst_n[n] = rst_n && !router_reset[n];

    // Fixed-build wrappers are verilated once as hierarchical blocks
    if (NumDims == 4) begin : g_4d
      sr_router_4d u_router (
          .clk_i         (clk),
          .rst_ni        (router_rst_n[n]),
          .node_i        (node_coords(n)),
          .extent_i      (Extent),
          .link_up_i     (link_up[n]),
          .flit_i        (flit_in[n]),
          .flit_o        (flit_out[n]),
          .credit_i      (credit_in[n]),
          .credit_o      (credit_out[n]),
          .sideband_i    (sideband_in[n]),
          .sideband_o    (sideband_out[n]),
          .inject_valid_i(inject_valid[n]),
          .inject_ready_o(inject_ready[n]),
          .inject_flit_i (inject_flit[n]),
          .eject_valid_o (eject_valid[n]),
          .eject_ready_i (eject_ready[n]),
          .eject_flit_o  (eject_flit[n]),
          .epoch_change_o(epoch_change[n]),
          .apb_req_i     (apb_req[n]),
          .apb_rsp_o     (apb_rsp[n]),
          .irq_o         (irq[n])
      );
    end else begin : g_3d
      // The gate-level check puts the synthesized router at one node
      if (n == GateNode) begin : g_gate
`ifdef SR_GATE_NODE
        sr_router_3d_gate u_router (
            .clk_i         (clk),
            .rst_ni        (router_rst_n[n]),
            .node_i        (node_coords(n)),
            .extent_i      (Extent),
            .link_up_i     (link_up[n]),
            .flit_i        (flit_in[n]),
            .flit_o        (flit_out[n]),
            .credit_i      (credit_in[n]),
            .credit_o      (credit_out[n]),
            .sideband_i    (sideband_in[n]),
            .sideband_o    (sideband_out[n]),
            .inject_valid_i(inject_valid[n]),
            .inject_ready_o(inject_ready[n]),
            .inject_flit_i (inject_flit[n]),
            .eject_valid_o (eject_valid[n]),
            .eject_ready_i (eject_ready[n]),
            .eject_flit_o  (eject_flit[n]),
            .epoch_change_o(epoch_change[n]),
            .apb_req_i     (apb_req[n]),
            .apb_rsp_o     (apb_rsp[n]),
            .irq_o         (irq[n])
        );
`endif
      end else begin : g_rtl
        sr_router_3d u_router (
            .clk_i         (clk),
            .rst_ni        (router_rst_n[n]),
            .node_i        (node_coords(n)),
            .extent_i      (Extent),
            .link_up_i     (link_up[n]),
            .flit_i        (flit_in[n]),
            .flit_o        (flit_out[n]),
            .credit_i      (credit_in[n]),
            .credit_o      (credit_out[n]),
            .sideband_i    (sideband_in[n]),
            .sideband_o    (sideband_out[n]),
            .inject_valid_i(inject_valid[n]),
            .inject_ready_o(inject_ready[n]),
            .inject_flit_i (inject_flit[n]),
            .eject_valid_o (eject_valid[n]),
            .eject_ready_i (eject_ready[n]),
            .eject_flit_o  (eject_flit[n]),
            .epoch_change_o(epoch_change[n]),
            .apb_req_i     (apb_req[n]),
            .apb_rsp_o     (apb_rsp[n]),
            .irq_o         (irq[n])
        );
      end
    end

    for (genvar d = 0; d < NumDims; d++) begin : g_dim
      localparam int unsigned Stride = Radix ** d;
      localparam int unsigned Coord = (n / Stride) % Radix;

      if (Coord + 1 < Radix) begin : g_link
        sr_tb_link #(
            .Cfg(Cfg)
        ) u_link (
            .clk_i       (clk),
            .rst_a_ni    (router_rst_n[n]),
            .rst_b_ni    (router_rst_n[n+Stride]),
            .up_a_i      (link_up[n][2*d]),
            .flit_a_i    (flit_out[n][2*d]),
            .credit_a_i  (credit_out[n][2*d]),
            .sideband_a_i(sideband_out[n][2*d]),
            .flit_a_o    (flit_in[n][2*d]),
            .credit_a_o  (credit_in[n][2*d]),
            .sideband_a_o(sideband_in[n][2*d]),
            .up_b_i      (link_up[n+Stride][2*d+1]),
            .flit_b_i    (flit_out[n+Stride][2*d+1]),
            .credit_b_i  (credit_out[n+Stride][2*d+1]),
            .sideband_b_i(sideband_out[n+Stride][2*d+1]),
            .flit_b_o    (flit_in[n+Stride][2*d+1]),
            .credit_b_o  (credit_in[n+Stride][2*d+1]),
            .sideband_b_o(sideband_in[n+Stride][2*d+1])
        );
      end else begin : g_plus_edge
        assign flit_in[n][2*d] = '0;
        assign credit_in[n][2*d] = '0;
        assign sideband_in[n][2*d] = '0;
      end

      if (Coord == 0) begin : g_minus_edge
        assign flit_in[n][2*d+1] = '0;
        assign credit_in[n][2*d+1] = '0;
        assign sideband_in[n][2*d+1] = '0;
      end
    end
  end

  // PER-CYCLE DRIVE AND MONITORS

  // Everything the testbench drives changes at the falling edge, and every
  // output it reads there is final for the cycle because inject_ready_o
  // depends on registers only.
  always @(negedge clk) begin
    cycle++;
    sr_tb_log::cycle = cycle;
    if (cycle > cycle_budget)
      sr_tb_log::fail($sformatf("cycle watchdog, budget of %0d cycles used up", cycle_budget));

    // Reset, outputs are checked from the next falling edge on
    reset_held = !rst_n;
    if (reset_request && rst_n) begin
      rst_n = 1'b0;
      if (env != null) env.reset_all();
      agent_reset();
    end else if (!reset_request && !rst_n) begin
      rst_n = 1'b1;
      reset_release = cycle;
      first_ready = -1;
    end

    // One router alone, its links drop at both ends in the cycle it enters reset
    for (int n = 0; n < node_count; n++) reset_before[n] = router_reset[n];
    if (env != null) router_reset_control();

    // Link state for this cycle
    if (env != null) cut_unsent();
    apply_link_events();
    for (int n = 0; n < node_count; n++)
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        bit up;
        up = link_enable[n][p] && cycle >= link_rise[n][p];
        if (env != null && up != link_up[n][p]) begin
          env.cycle = cycle;
          env.end_changed(n, p, up);
        end
        link_up[n][p] = up;
      end
    if (env != null) link_changes();
    if (env != null) router_reset_losses();

    if (!rst_n || env == null) begin
      for (int n = 0; n < node_count; n++) begin
        inject_valid[n] = '0;
        inject_flit[n] = '0;
        eject_ready[n] = '0;
        apb_req[n] = '0;
      end
      if (reset_held && !rst_n && env != null) reset_quiet_check();
    end else begin
      env.cycle = cycle;
      env.generate_traffic();
      for (int n = 0; n < node_count; n++) begin
        for (int p = 0; p < int'(NumNetPorts); p++) begin
          if (flit_out[n][p].valid && link_up[n][p]) begin
            if (flit_out[n][p].head) env.head_out(n, sr_port_t'(p + 1), flit_out[n][p]);
            env.link_sent(n, p, flit_out[n][p]);
            if (env.stream_enable) stream_flit(n, p, flit_out[n][p]);
            if (cut_armed[n][p]) cut_check(n, p, flit_out[n][p]);
            if (n == count_node && p == count_port) count_flit(flit_out[n][p]);
          end
          // flit_in was settled before link_up changed at this edge, so a
          // flit counts only where this cycle's link_up is high
          if (flit_in[n][p].valid && link_up[n][p]) begin
            if (flit_in[n][p].head) head_node[flit_in[n][p].data[HeadPayloadLsb+:IdWidth]] = n;
            env.link_received(n, p, flit_in[n][p]);
            if (env.latency_enable && flit_in[n][p].head)
              env.head_in(n, sr_port_t'(p + 1), flit_in[n][p]);
          end
        end
        for (int p = 0; p < int'(NumNetPorts); p++)
          if (sideband_out[n][p].valid) begin
            env.sideband_seen(n, sideband_out[n][p].word);
            break;
          end
        for (int p = 0; p < int'(NumNetPorts); p++)
          if (sideband_out[n][p].valid && port_exists(n, p) && link_up[n][p] && link_up[neighbor_of(n, p)][p ^ 1])
            env.port_word(n, p, sideband_out[n][p].word);

        if (epoch_change[n] && !change_before[n]) env.fence_count[n]++;
        change_before[n] = epoch_change[n];
        env.epoch_change_now[n] = epoch_change[n];

        // A router entering reset in this cycle takes and offers nothing,
        // although its outputs read here are still those from before
        for (int c = 0; c < 2; c++) begin
          bit             ready;
          bit             valid;
          sr_local_flit_t flit;
          ready = env.eject_ready(n, c);
          eject_ready[n][c] = ready;
          if (c == 1 && eject_valid[n][c] && ready && !router_reset[n]) response_flits[n]++;
          env.eject_step(n, c, eject_valid[n][c] && !router_reset[n], ready, eject_flit[n][c]);
          env.inject_step(n, c, inject_ready[n][c] && !router_reset[n], valid, flit);
          inject_valid[n][c] = valid;
          inject_flit[n][c] = flit;
          if (inject_ready[n][c] && first_ready < 0) first_ready = cycle;
          if (release_at[n] >= 0) local_after_reset(n, c, valid, flit);
        end
        if (reset_before[n]) router_quiet_check(n);
        if (release_at[n] >= 0) rejoin_watch(n);
        irq_monitor(n);
      end
      env.resolve_step();
      if (removal_node >= 0) removal_watch();
      if (word_log_on) word_log_step();
      if (gone_node >= 0) gone_watch();
      if (watch_on) pin_watch();
      agent_poll();
      for (int n = 0; n < node_count; n++) begin
        if (apb_manual[n]) apb_manual_step(n);
        if (!apb_manual[n]) apb_step(n);
      end
      env.watchdog();
    end
  end

  // APB access phase, sampled at the rising edge that completes it
  always @(posedge clk)
    for (int n = 0; n < node_count; n++)
      if (apb_req[n].psel && apb_req[n].penable) begin
        apb_rdata[n] = apb_rsp[n].prdata;
        apb_error[n] = apb_rsp[n].pslverr;
        apb_ready[n] = apb_rsp[n].pready;
      end

  // LINK EVENTS

  function automatic void schedule_link(int unsigned n, int unsigned p, longint at, bit up);
    link_event_t event_entry;
    event_entry.at = at;
    event_entry.node = n;
    event_entry.port = p;
    event_entry.up = up;
    link_events.push_back(event_entry);
  endfunction

  function automatic void apply_link_events();
    for (int i = link_events.size() - 1; i >= 0; i--)
      if (link_events[i].at <= cycle) begin
        link_enable[link_events[i].node][link_events[i].port] = link_events[i].up;
        if (link_events[i].up) link_rise[link_events[i].node][link_events[i].port] = cycle;
        link_events.delete(i);
      end
  endfunction

  // A link fails when its first end falls and is restored when both are up
  function automatic void link_changes();
    for (int n = 0; n < node_count; n++)
      for (int d = 0; d < int'(NumDims); d++) begin
        int unsigned far;
        bit          both;
        if (!port_exists(n, 2 * d)) continue;
        far = neighbor_of(n, 2 * d);
        both = link_up[n][2*d] && link_up[far][2*d+1];
        if (link_both[n][2*d] && !both) begin
          env.cycle = cycle;
          env.link_failed(n, 2 * d);
          env.set_link_fault(n, 2 * d, 1'b1);
          hot_until[n] = cycle + 4000;
          hot_until[far] = cycle + 4000;
        end else if (!link_both[n][2*d] && both) begin
          env.cycle = cycle;
          env.link_restored(n, 2 * d);
          env.set_link_fault(n, 2 * d, 1'b0);
        end
        link_both[n][2*d] = both;
      end
  endfunction

  // MANAGEMENT AGENT

  function automatic void agent_reset();
    for (int n = 0; n < node_count; n++) begin
      apb_ops[n].delete();
      apb_phase[n] = 0;
      apb_req[n] = '0;
      irq_enabled[n] = '0;
      irq_before[n] = 0;
      irq_pending[n] = 0;
      epoch_irq[n] = -1;
      run_epoch[n] = '0;
      run_cycle[n] = -1;
      removed_irq[n] = 0;
      epoch_irqs[n] = 0;
      hot_until[n] = 0;
      last_poll[n] = 0;
      change_before[n] = 0;
      for (int e = 0; e < 16; e++) epoch_record[n][e] = 0;
    end
  endfunction

  function automatic void apb_push(int unsigned n, apb_op_e kind, logic [11:0] addr, logic [31:0] data);
    apb_op_t op;
    op.kind = kind;
    op.addr = addr;
    op.data = data;
    apb_ops[n].push_back(op);
  endfunction

  // Setup and access phase, two cycles per transfer with no wait states
  function automatic void apb_step(int unsigned n);
    if (apb_phase[n] == 2) begin
      apb_op_t op;
      op = apb_ops[n].pop_front();
      `SR_CHECK(apb_ready[n], $sformatf("router %s: pready low in the access phase to %h", env.node_str(n), op.addr));
      apb_phase[n] = 0;
      apb_done(n, op, apb_rdata[n], apb_error[n]);
    end else if (apb_phase[n] == 1) begin
      apb_req[n].penable = 1'b1;
      apb_phase[n] = 2;
      return;
    end
    if (apb_ops[n].size() == 0) begin
      apb_req[n] = '0;
      return;
    end
    apb_req[n].psel = 1'b1;
    apb_req[n].penable = 1'b0;
    apb_req[n].paddr = apb_ops[n][0].addr;
    apb_req[n].pwrite = apb_ops[n][0].kind == OpWrite;
    apb_req[n].pwdata = apb_ops[n][0].data;
    apb_req[n].pstrb = 4'hf;
    apb_phase[n] = 1;
  endfunction

  function automatic void apb_done(int unsigned n, apb_op_t op, logic [31:0] data, bit error);
    if (op.kind != OpRead && op.kind != OpWrite)
      `SR_CHECK(!error, $sformatf("router %s: pslverr on a read of %h", env.node_str(n), op.addr));
    case (op.kind)
      OpRead: begin
        apb_value[n] = data;
        apb_value_error[n] = error;
        reads_done[n]++;
      end
      OpReadEpoch: epoch_read(n, data);
      OpReadRemoval:
        if (data[1] && int'(n) == gone_node && gone_seen < 0) begin
          gone_seen = cycle;
          $display("router %s: REMOVAL bit 1 read set at cycle %0d", env.node_str(n), cycle);
        end
      OpReadCount: begin
        record_expect[n] = data;
        record_read[n] = 0;
        if (data != 0) apb_push(n, OpReadHigh, RegRecordHigh, '0);
      end
      OpReadHigh: begin
        if (data[31]) begin
          record_high[n] = data;
          apb_push(n, OpReadLow, RegRecordLow, '0);
          apb_push(n, OpWrite, RegRecordPop, '0);
          apb_push(n, OpReadHigh, RegRecordHigh, '0);
        end else begin
          `SR_CHECK(record_read[n] >= record_expect[n],
                    $sformatf("router %s: RECORD_COUNT was %0d but only %0d records were valid",
                              env.node_str(n), record_expect[n], record_read[n]));
        end
      end
      OpReadLow: begin
        record_read[n]++;
        record_log.push_back('{n, cycle, record_high[n], data});
        if (record_high[n][28:26] == RecordEpochChange) epoch_record[n][record_high[n][19:16]] = 1;
        env.record_seen(n, data, record_high[n]);
      end
      OpReadIrq: begin
        irq_pending[n] = 0;
        `SR_CHECK((data[3:0] & irq_enabled[n]) != 0,
                  $sformatf("router %s: irq_o rose with IRQ_STATUS %h and IRQ_ENABLE %h", env.node_str(n),
                            data, irq_enabled[n]));
        if (data[IrqEpoch]) epoch_irqs[n]++;
        if (data[IrqEpoch] && epoch_irq[n] < 0) epoch_irq[n] = irq_rise[n] - 2;
        if (data[IrqRemoved]) removed_irq[n] = 1;
        apb_push(n, OpWrite, RegIrqStatus, data);
        apb_push(n, OpReadEpoch, RegEpoch, '0);
      end
      default: ;
    endcase
  endfunction

  // A router runs its active epoch while idle. The cycle comes from the
  // EPOCH interrupt, which reaches irq_o two cycles after the epoch became active.
  function automatic void epoch_read(int unsigned n, logic [31:0] data);
    sr_epoch_t active;
    active = data[3:0];
    `SR_CHECK(env.epoch_known[active] && data[13:12] != 2'd3,
              $sformatf("router %s: EPOCH %h names an epoch never started or a bad phase", env.node_str(n), data));
    if (data[13:12] == 2'd2) draining_seen = 1;
    if (data[13:12] != 2'd0 || active == run_epoch[n]) return;
    run_epoch[n] = active;
    run_cycle[n] = (epoch_irq[n] >= 0) ? epoch_irq[n] : cycle;
    epoch_irq[n] = -1;
  endfunction

  function automatic void irq_monitor(int unsigned n);
    if (irq_enabled[n] == '0)
      `SR_CHECK(!irq[n], $sformatf("router %s: irq_o high with no interrupt enabled", env.node_str(n)));
    if (irq[n] && !irq_before[n]) begin
      irq_rise[n] = cycle;
      if (!irq_pending[n]) begin
        irq_pending[n] = 1;
        apb_push(n, OpReadIrq, RegIrqStatus, '0);
      end
    end
    irq_before[n] = irq[n];
  endfunction

  // Records are read one router per cycle in turn, and every eight cycles
  // from the routers next to a recent fault, so a burst does not overflow
  function automatic void agent_poll();
    if (!mgmt_poll) return;
    if (epoch_watch)
      for (int n = 0; n < node_count; n++)
        if (apb_ops[n].size() == 0 && !poll_paused[n]) apb_push(n, OpReadEpoch, RegEpoch, '0);
    for (int n = 0; n < node_count; n++)
      if (cycle < hot_until[n] && cycle - last_poll[n] >= 8 && apb_ops[n].size() == 0 && !poll_paused[n]) begin
        apb_push(n, OpReadCount, RegRecordCount, '0);
        last_poll[n] = cycle;
      end
    if (apb_ops[poll_next].size() == 0 && !poll_paused[poll_next]) begin
      apb_push(poll_next, OpReadEpoch, RegEpoch, '0);
      apb_push(poll_next, OpReadCount, RegRecordCount, '0);
      last_poll[poll_next] = cycle;
    end
    poll_next = (poll_next + 1) % NumNodes;
  endfunction

  function automatic void reset_quiet_check();
    for (int n = 0; n < node_count; n++) begin
      for (int p = 0; p < int'(NumNetPorts); p++)
        `SR_CHECK(!flit_out[n][p].valid && !credit_out[n][p].valid && !sideband_out[n][p].valid,
                  $sformatf("router %s port %0d: valid output during reset", env.node_str(n), p + 1));
      `SR_CHECK(inject_ready[n] == '0,
                $sformatf("router %s: inject_ready_o high during reset", env.node_str(n)));
    end
  endfunction

  // SINGLE ROUTER RESET STEPS

  function automatic void router_reset_control();
    for (int n = 0; n < node_count; n++) begin
      if (cycle == reset_at[n] && !router_reset[n]) begin
        router_reset[n] = 1;
        reset_enter(n);
      end else if (cycle == release_at[n] && router_reset[n]) begin
        router_reset[n] = 0;
        reset_leave(n);
      end

      // A router in reset has no epoch, so its link changes are no triggers
      if (router_reset[n]) env.word_reset(n);
    end
  endfunction

  function automatic void reset_enter(int unsigned n);
    // Both ends of every link of the router drop in this cycle
    for (int p = 0; p < int'(NumNetPorts); p++)
      if (port_exists(n, p)) begin
        link_enable[n][p] = 0;
        link_enable[neighbor_of(n, p)][p ^ 1] = 0;
      end

    // The NI abandons a packet it was injecting and closes the one it was taking
    for (int c = 0; c < 2; c++) begin
      int unsigned slot;
      slot = n * 2 + c;
      if (env.inject_id[slot] >= 0 && env.inject_index[slot] > 0) begin
        $display("router %s NI abandons packet %0d after %0d flits", env.node_str(n), env.inject_id[slot],
                 env.inject_index[slot]);
        env.inject_id[slot] = -1;
        env.inject_index[slot] = 0;
        env.inject_offered[slot] = 0;
      end
      env.eject_id[slot] = -1;
      env.eject_last_stall[slot] = 0;
    end

    // Worms sent on the router's links whose head no neighbor has taken. The
    // wire lists are read before the link drop clears them.
    for (int p = 0; p < int'(NumNetPorts); p++)
      for (int v = 0; v < int'(NumVcs); v++) begin
        int key;
        key = (int'(n) * int'(MaxNetPorts) + p) * int'(NumVcs) + v;
        if (env.wire_worms.exists(key))
          foreach (env.wire_worms[key][i]) begin
            int unsigned id;
            id = env.wire_worms[key][i];
            if (!head_node.exists(id) || head_node[id] == int'(n)) reset_unseen.push_back(id);
          end
      end

    // Worms on the links into the router, for the report
    for (int p = 0; p < int'(NumNetPorts); p++)
      if (port_exists(n, p)) begin
        int unsigned direction;
        direction = neighbor_of(n, p) * MaxNetPorts + (p ^ 1);
        for (int v = 0; v < int'(NumVcs); v++) begin
          int     key;
          int     worms[$];
          int     tails[$];
          longint tail_cycles[$];
          key = int'(direction) * int'(NumVcs) + v;
          if (env.wire_worms.exists(key)) worms = env.wire_worms[key];
          if (env.recent_tail_id.exists(int'(direction))) begin
            tails = env.recent_tail_id[direction];
            tail_cycles = env.recent_tail_cycle[direction];
          end
          if (env.sent_open[direction][v] >= 0 || worms.size() != 0)
            $display("router %s port %0d VC %0d at reset: open worm %0d, tail not received %p, recent tails %p at %p",
                     env.node_str(neighbor_of(n, p)), (p ^ 1) + 1, v, env.sent_open[direction][v], worms, tails,
                     tail_cycles);
        end
      end

    // Management agent: a transfer already sampled completes, the rest is dropped
    if (apb_phase[n] == 2) apb_step(n);
    apb_ops[n].delete();
    apb_phase[n] = 0;
    apb_req[n] = '0;
    apb_manual[n] = 1;
    poll_paused[n] = 1;
    irq_enabled[n] = '0;
    irq_pending[n] = 0;
    epoch_irq[n] = -1;
    run_epoch[n] = env.newest_epoch + 4'd8;
    run_cycle[n] = -1;
    for (int e = 0; e < 16; e++) epoch_record[n][e] = 0;

    // Counters start again from zero
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      base_sent[n][p] = env.sent_count[n * MaxNetPorts + p];
      base_received[n][p] = env.received_count[n * MaxNetPorts + p];
    end
    for (int p = 0; p <= int'(NumNetPorts); p++) base_records[n][p] = env.packet_records[n][p];
    $display("router %s enters reset at cycle %0d", env.node_str(n), cycle);
  endfunction

  // Each link end rises on its own cycle after the release, never in it
  function automatic void reset_leave(int unsigned n);
    for (int p = 0; p < int'(NumNetPorts); p++)
      if (port_exists(n, p)) begin
        int unsigned far;
        far = neighbor_of(n, p);
        link_enable[n][p] = 1;
        link_rise[n][p] = cycle + 1 + $urandom_range(reset_skew);
        link_enable[far][p ^ 1] = 1;
        link_rise[far][p ^ 1] = cycle + 1 + $urandom_range(reset_skew);
      end
    rejoin_wait[n] = 1;
    rejoin_run[n] = -1;
    change_low[n] = -1;
    $display("router %s leaves reset at cycle %0d", env.node_str(n), cycle);
  endfunction

  // Packets held in the router, and those only on its outgoing wires, are
  // lost without a record. The link drop has marked the rest of the packets
  // on its links, and their records are required.
  function automatic void router_reset_losses();
    for (int n = 0; n < node_count; n++) begin
      int unsigned held;
      if (cycle != reset_at[n]) continue;
      held = 0;
      foreach (env.inflight[id])
        if (env.packets[id].state == PacketInNetwork && env.packets[id].at_node == n &&
            !env.packets[id].affected) begin
          reset_lost.push_back(id);
          env.exclude(id);
          held++;
        end
      foreach (reset_unseen[i]) begin
        reset_lost.push_back(reset_unseen[i]);
        env.exclude(reset_unseen[i]);
      end
      $display("router %s reset: %0d packets inside it and %0d on its outgoing wires are lost", env.node_str(n),
               held, reset_unseen.size());
      reset_unseen.delete();
    end
  endfunction

  // Outputs read here are those of a cycle in reset
  function automatic void router_quiet_check(int unsigned n);
    for (int p = 0; p < int'(NumNetPorts); p++)
      `SR_CHECK(!flit_out[n][p].valid && !credit_out[n][p].valid && credit_out[n][p].init == '0 &&
                !sideband_out[n][p].valid,
                $sformatf("router %s port %0d in reset: flit valid %0d, credit valid %0d, credit-init %b, sideband valid %0d",
                          env.node_str(n), p + 1, flit_out[n][p].valid, credit_out[n][p].valid,
                          credit_out[n][p].init, sideband_out[n][p].valid));
    `SR_CHECK(inject_ready[n] == '0 && eject_valid[n] == '0,
              $sformatf("router %s in reset: inject_ready_o %b, eject_valid_o %b", env.node_str(n), inject_ready[n],
                        eject_valid[n]));
    `SR_CHECK(!apb_rsp[n].pready && !apb_rsp[n].pslverr && apb_rsp[n].prdata == '0,
              $sformatf("router %s in reset: pready %0d, pslverr %0d, prdata %h", env.node_str(n), apb_rsp[n].pready,
                        apb_rsp[n].pslverr, apb_rsp[n].prdata));
    `SR_CHECK(!irq[n], $sformatf("router %s in reset: irq_o high", env.node_str(n)));
  endfunction

  // The local input after the release: the offer of the first cycle, the
  // first head taken and the epoch-change indication
  function automatic void local_after_reset(int unsigned n, int unsigned c, bit valid, sr_local_flit_t flit);
    if (cycle < release_at[n]) return;
    if (cycle == release_at[n]) begin
      first_offer[n][c] = (valid && flit.head) ? env.inject_id[n * 2 + c] : -1;
      first_take[n][c] = -1;
      first_take_id[n][c] = -1;
      `SR_CHECK(first_offer[n][c] >= 0,
                $sformatf("router %s: the NI offers no head on class %0d in the first cycle after reset", env.node_str(n), c));
      `SR_CHECK(!inject_ready[n][c],
                $sformatf("router %s: inject_ready_o[%0d] high in the first cycle after reset", env.node_str(n), c));
      `SR_CHECK(epoch_change[n],
                $sformatf("router %s: epoch_change_o low in the first cycle after reset", env.node_str(n)));
    end
    if (first_take[n][c] < 0 && valid && flit.head && inject_ready[n][c]) begin
      first_take[n][c] = cycle;
      first_take_id[n][c] = flit.data[HeadPayloadLsb+:IdWidth];
    end
    if (change_low[n] < 0 && rejoin_wait[n] && !epoch_change[n]) change_low[n] = cycle;
  endfunction

  // The first run after reset raises the EPOCH interrupt two cycles later
  function automatic void rejoin_watch(int unsigned n);
    if (!rejoin_wait[n] || !irq[n] || irq_before[n]) return;
    rejoin_run[n] = cycle - 2;
    rejoin_wait[n] = 0;
    poll_paused[n] = 0;
    $display("router %s runs its first epoch after reset in cycle %0d", env.node_str(n), rejoin_run[n]);
  endfunction

  // APB around the release, driven here instead of by the agent
  function automatic void apb_manual_step(int unsigned n);
    sr_apb_req_t request;
    request = '0;
    request.pstrb = 4'hf;
    case (reset_apb[n])
      ApbFirstRead:
        if (cycle == release_at[n] - 1 || cycle == release_at[n]) begin
          request.psel = 1'b1;
          request.penable = cycle == release_at[n];
          request.paddr = RegId;
        end
      ApbHeldWrite:
        if (cycle >= reset_at[n] + 2 && cycle <= release_at[n]) begin
          request.psel = 1'b1;
          request.penable = cycle > reset_at[n] + 2;
          request.paddr = RegIrqEnable;
          request.pwrite = 1'b1;
          request.pwdata = IrqEnableValue;
        end
      default: ;
    endcase
    apb_req[n] = request;

    // Sampled at the rising edge that ends the first cycle after reset
    if (cycle == release_at[n]) begin
      apb_ready[n] = 0;
      apb_error[n] = 1;
      apb_rdata[n] = 32'hdead_beef;
    end
    if (cycle != release_at[n] + 1) return;
    case (reset_apb[n])
      ApbFirstRead: begin
        `SR_CHECK(apb_ready[n] && !apb_error[n] && apb_rdata[n] == IdValue,
                  $sformatf("router %s: ID read in the first cycle after reset, pready %0d pslverr %0d prdata %h, expected %h",
                            env.node_str(n), apb_ready[n], apb_error[n], apb_rdata[n], IdValue));
      end
      ApbHeldWrite: begin
        `SR_CHECK(apb_ready[n] && !apb_error[n],
                  $sformatf("router %s: IRQ_ENABLE write held through reset, pready %0d pslverr %0d in the first cycle after",
                            env.node_str(n), apb_ready[n], apb_error[n]));
        irq_enabled[n] = IrqEnableValue[3:0];
      end
      default: ;
    endcase
    apb_manual[n] = 0;
  endfunction

  function automatic void flit_id(sr_flit_t flit, output int unsigned id, output int unsigned index);
    if (flit.head) begin
      id = flit.data[HeadPayloadLsb+:IdWidth];
      index = 0;
    end else begin
      id = flit.data[IdWidth-1:0];
      index = flit.data[IdWidth+:IndexWidth];
    end
  endfunction

  function automatic void stream_flit(int n, int p, sr_flit_t flit);
    int unsigned id;
    int unsigned index;
    flit_id(flit, id, index);
    env.stream_out(n, sr_port_t'(p + 1), id, index);
  endfunction

  function automatic void count_flit(sr_flit_t flit);
    if (count_first < 0) count_first = cycle;
    if (cycle >= count_start && cycle < count_end) begin
      count_flits++;
      if (count_last >= 0 && cycle - count_last > 1) begin
        if (flit.head) count_head_gaps += cycle - count_last - 1;
        else count_body_gaps += cycle - count_last - 1;
      end
      if (count_last >= 0 && flit.head) begin
        longint gap;
        gap = cycle - count_last - 1;
        count_heads++;
        if (count_gap_min < 0 || gap < count_gap_min) count_gap_min = gap;
        if (gap > count_gap_max) count_gap_max = gap;
      end
      count_last = cycle;
    end
  endfunction

  // Drop both ends of the link, the far end cut_skew cycles after the sender
  function automatic void cut_now(int n, int p, longint at, int unsigned id, int unsigned index);
    int unsigned far;
    longint      far_at;
    far = neighbor_of(n, p);
    far_at = at + cut_skew[n][p];
    cut_armed[n][p] = 0;
    cut_cycle[n][p] = at;
    last_cut_cycle = (far_at < at) ? far_at : at;
    schedule_link(n, p, at, 1'b0);
    schedule_link(far, p ^ 1, far_at, 1'b0);
    $display("link cut at router %s port %0d on flit %0d of packet %0d, mode %0d, sender end at cycle %0d, far end at %0d",
             env.node_str(n), p + 1, index, id, cut_mode[n][p], at, far_at);
  endfunction

  function automatic bit flit_is(sr_flit_t flit, int unsigned id, int unsigned index);
    int unsigned flit_packet;
    int unsigned flit_index;
    if (!flit.valid) return 0;
    flit_id(flit, flit_packet, flit_index);
    return flit_packet == id && flit_index == index && !(flit.poison && !flit.head);
  endfunction

  // Mode 0, the flit is on the pins and the link drops in the same cycle
  function automatic void cut_unsent();
    for (int n = 0; n < node_count; n++)
      for (int p = 0; p < int'(NumNetPorts); p++)
        if (cut_armed[n][p] && cut_mode[n][p] == 0 && link_up[n][p] &&
            flit_is(flit_out[n][p], cut_packet[n][p], cut_index[n][p]))
          cut_now(n, p, cycle, cut_packet[n][p], cut_index[n][p]);
  endfunction

  function automatic void cut_check(int n, int p, sr_flit_t flit);
    if (cut_mode[n][p] == 0 || !flit_is(flit, cut_packet[n][p], cut_index[n][p])) return;
    cut_now(n, p, cycle + cut_mode[n][p], cut_packet[n][p], cut_index[n][p]);
  endfunction

  // SCENARIO HELPERS

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Every link end rises at its own cycle within the skew
  task automatic links_up(int unsigned skew);
    for (int n = 0; n < node_count; n++)
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        link_enable[n][p] = port_exists(n, p);
        link_rise[n][p] = cycle + 2 + $urandom_range(skew);
      end
  endtask

  task automatic links_down();
    for (int n = 0; n < node_count; n++)
      for (int p = 0; p < int'(NumNetPorts); p++) link_enable[n][p] = 0;
  endtask

  // Arm a cut of the link on port (p + 1) of router n at one flit
  task automatic arm_cut(int n, int p, int unsigned id, int unsigned index, int unsigned mode, int skew);
    cut_armed[n][p] = 1;
    cut_packet[n][p] = id;
    cut_index[n][p] = index;
    cut_mode[n][p] = mode;
    cut_skew[n][p] = skew;
  endtask

  task automatic start_mesh(int unsigned skew, int unsigned settle);
    reset_request = 1;
    links_down();
    wait_cycles(8);
    reset_request = 0;
    wait_cycles(1);
    links_up(skew);
    // Wait for credit-init and a sideband word on every port
    wait_cycles(settle);
    // Ordered injection is held until every router has joined and dropped its
    // epoch-change indication, so scenarios start from there
    wait_indication_low(8000);
  endtask

  task automatic wait_indication_low(longint budget);
    longint start;
    bit     high;
    start = cycle;
    forever begin
      high = 0;
      for (int n = 0; n < node_count; n++) if (epoch_change[n] === 1'b1) high = 1;
      if (!high) break;
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("epoch-change indication still high %0d cycles after reset",
                                  budget));
      wait_cycles(1);
    end
  endtask

  task automatic drain(longint budget);
    longint start;
    start = cycle;
    env.gen_enable = 0;
    while (env.outstanding != 0) begin
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("drain: %0d packets outstanding after %0d cycles", env.outstanding,
                                  budget));
      wait_cycles(1);
    end
  endtask

  // Wait until one packet is delivered or the budget is used up
  task automatic wait_delivered(int unsigned id, longint budget);
    longint start;
    start = cycle;
    while (env.packets[id].state != PacketDelivered) begin
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("packet %0d from %s to %s not delivered in %0d cycles", id,
                                  env.node_str(env.packets[id].src),
                                  env.node_str(env.packets[id].dst), budget));
      wait_cycles(1);
    end
  endtask

  function automatic int unsigned interior_node();
    int unsigned node;
    node = 0;
    for (int d = 0; d < int'(NumDims); d++) node += Radix ** d;
    return node;
  endfunction

  task automatic finish_checks();
    env.drain_check();
    for (int e = 0; e < 16; e++)
      if (env.epoch_known[e]) env.dependency_check(e);
  endtask

  // TESTS

  // Heads one at a time on an idle mesh, every hop timed
  task automatic test_latency();
    int unsigned center;
    int unsigned ids[$];
    int unsigned uncovered;
    center = interior_node();
    start_mesh(8, 300);
    env.latency_enable = 1;
    env.prefer_check = 1;

    // Straight through the center from every side, both classes
    for (int p = 0; p < int'(NumNetPorts); p++)
      for (int c = 0; c < 2; c++)
        ids.push_back(env.add_packet(neighbor_of(center, p), neighbor_of(center, p ^ 1), c, 1, 0));

    // From and to the center's local port
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      ids.push_back(env.add_packet(center, neighbor_of(center, p), p % 2, 2, 0));
      ids.push_back(env.add_packet(neighbor_of(center, p), center, p % 2, 2, 0));
    end

    // Random pairs, many routes in the last plane's inc network
    for (int i = 0; i < 40; i++) begin
      int unsigned src;
      int unsigned dst;
      src = $urandom_range(NumNodes - 1);
      dst = env.random_dst(src);
      ids.push_back(env.add_packet(src, dst, $urandom_range(1), $urandom_range(3, 1),
                                   $urandom_range(3) == 0));
    end

    // One at a time so that every router is idle
    foreach (ids[i]) begin
      int unsigned id;
      id = ids[i];
      env.source_queue[env.packets[id].src * 2 + env.packets[id].msg_class].delete();
    end
    foreach (ids[i]) begin
      int unsigned id;
      id = ids[i];
      env.source_queue[env.packets[id].src * 2 + env.packets[id].msg_class].push_back(id);
      wait_delivered(id, 2000);
      wait_cycles(20);
    end

    uncovered = 0;
    for (int p = 0; p <= int'(NumNetPorts); p++)
      if (env.latency_seen[center][p] == 0) begin
        $display("no head measured at router %s input %0d", env.node_str(center), p);
        uncovered++;
      end
    sr_tb_log::measure("head_latency", real'(env.latency_max_hop), "cycles", "4");
    $display("heads measured with equal candidates: %0d, hops off 4 cycles: %0d", env.latency_equal,
             env.latency_bad);
    `SR_CHECK(uncovered == 0, $sformatf("%0d inputs of the center router not measured", uncovered));
    `SR_CHECK(env.latency_equal > 0, "no head measured with equal candidates");
    `SR_CHECK(env.latency_bad == 0,
              $sformatf("%0d hops not at 4 cycles, worst %0d", env.latency_bad, env.latency_max_hop));
    finish_checks();
  endtask

  // 17-flit packets one at a time on an idle mesh
  task automatic test_streaming();
    int unsigned center;
    center = interior_node();
    start_mesh(8, 300);
    env.stream_enable = 1;
    env.prefer_check = 1;
    for (int i = 0; i < 12; i++) begin
      int unsigned src;
      int unsigned dst;
      int unsigned id;
      src = (i < 2 * int'(NumNetPorts)) ? neighbor_of(center, i % NumNetPorts) : $urandom_range(NumNodes - 1);
      dst = (i < int'(NumNetPorts)) ? neighbor_of(center, (i % NumNetPorts) ^ 1) : env.random_dst(src);
      id = env.add_packet(src, dst, i % 2, MaxFlits, 0);
      wait_delivered(id, 2000);
      wait_cycles(20);
    end
    $display("stream flits checked back to back: %0d", env.stream_flits);
    `SR_CHECK(env.stream_flits >= 12 * (MaxFlits - 1), "too few streamed flits seen");
    finish_checks();
  endtask

  // One flow on one VC over one link, 17-flit packets without a gap
  task automatic test_single_vc_stream();
    int unsigned src;
    int unsigned dst;
    longint      window;
    longint      rounds;
    real         rate;
    real         packet_limit;
    real         credit_limit;
    real         expected;
    src = interior_node();
    dst = neighbor_of(src, 0);
    start_mesh(8, 300);
    count_node = src;
    count_port = 0;
    count_start = -1;
    rounds = 100;
    window = 27 * rounds;

    while (count_start < 0 || cycle < count_end) begin
      if (env.source_queue[src * 2].size() < 2) void'(env.add_packet(src, dst, 0, MaxFlits, 0));
      if (count_start < 0 && count_first >= 0) begin
        count_start = count_first + 300;
        count_end = count_start + window;
      end
      wait_cycles(1);
    end
    drain(5000);

    // One idle cycle per packet and 18 credits per 27-cycle stream loop for
    // a VC alone on its link, the lower rate binds
    packet_limit = real'(MaxFlits) / real'(MaxFlits + 1);
    credit_limit = 18.0 / 27.0;
    expected = (packet_limit < credit_limit) ? packet_limit : credit_limit;
    rate = real'(count_flits) / real'(window);
    sr_tb_log::measure("single_vc_rate", rate, "flits/cycle", $sformatf("%0.4f", expected));
    $display("single VC: %0d flits in %0d cycles, stated limits %0d of %0d per packet and 18 of 27 per credit loop",
             count_flits, window, MaxFlits, MaxFlits + 1);
    $display("idle cycles on the link: %0d before a head, %0d inside a packet", count_head_gaps,
             count_body_gaps);
    $display("heads after a tail: %0d, idle cycles before one: %0d to %0d", count_heads, count_gap_min,
             count_gap_max);
    $display("most flits outstanding on one VC: %0d, flit to credit at the sender pins: %0d to %0d cycles",
             sr_tb_log::max_outstanding, sr_tb_log::loop_min, sr_tb_log::loop_max);
    `SR_CHECK(count_heads > 0, "no back-to-back head seen in the window");
    `SR_CHECK(count_gap_min == 1,
              $sformatf("fewest idle cycles before a back-to-back head %0d, expected 1", count_gap_min));
    `SR_CHECK(real'(count_flits) >= expected * real'(window) - 18.0,
              $sformatf("single VC rate %0d flits in %0d cycles, below the stated %0.4f", count_flits,
                        window, expected));
    `SR_CHECK(count_flits <= 18 * rounds + 18,
              $sformatf("single VC rate %0d flits in %0d cycles, above what 18 credits allow",
                        count_flits, window));
    finish_checks();
  endtask

  // Uniform random traffic over a sweep of offered loads
  task automatic test_uniform(string name, longint warmup, longint window, int unsigned ordered_pct,
                              string unit, real target);
    real loads[8] = '{0.20, 0.30, 0.40, 0.45, 0.50, 0.55, 0.60, 0.70};
    real accepted[8];
    real offered;
    real peak;
    real peak_load;
    start_mesh(16, 200);
    env.gen_flits_min = 9;
    env.gen_flits_max = 9;
    env.gen_queue_cap = 0;
    env.gen_ordered_pct = ordered_pct;
    env.e2e_timeout = 30000;
    peak = 0.0;
    peak_load = 0.0;

    // One point per load, the mesh drained empty in between
    foreach (loads[i]) begin
      env.gen_load = loads[i];
      env.window_start = cycle + warmup;
      env.window_end = env.window_start + window;
      env.window_flits = 0;
      env.window_offered = 0;
      env.delivered_packets = 0;
      env.latency_sum = 0;
      env.latency_max = 0;
      env.gen_enable = 1;
      wait_cycles(warmup + window);
      drain(60000);

      accepted[i] = real'(env.window_flits) / real'(NumNodes * window);
      offered = real'(env.window_offered) / real'(NumNodes * window);
      $display("load %0.2f: offered %0.4f accepted %0.4f, delivered %0d packets, mean latency %0.1f, worst %0d cycles",
               loads[i], offered, accepted[i], env.delivered_packets,
               real'(env.latency_sum) / real'(env.delivered_packets), env.latency_max);
      if (accepted[i] > peak) begin
        peak = accepted[i];
        peak_load = loads[i];
      end
    end
    finish_checks();

    // The figures are stated only once the drains and the checks of the whole sweep have passed
    foreach (loads[i])
      sr_tb_log::measure($sformatf("%s_accepted_%0.2f", name, loads[i]), accepted[i], unit, "none");
    $display("peak accepted %0.4f at offered load %0.2f", peak, peak_load);
    if (target > 0.0) begin
      sr_tb_log::measure({name, "_throughput"}, peak, unit, $sformatf("%0.2f", target));
      `SR_CHECK(peak >= target,
                $sformatf("[throughput] peak accepted throughput %0.4f of the bisection bound, target %0.2f", peak,
                          target));
    end else begin
      sr_tb_log::measure({name, "_throughput"}, peak, unit, "none");
    end
  endtask

  // Requests to two nodes are held while responses to them must drain.
  // Credits: "The other class thus moves at least six flits per credit loop
  // on the link, and each of its VCs at least two, which is the guarantee the
  // two classes give each other." Local port: "A blocked class never holds up
  // the other." A held node ejects one response at a time over one VC of one
  // link, so while enough response flits for it are in the network it must
  // eject at least two of them per credit loop. Responses are offered above
  // that rate and need not all arrive during the hold.
  task automatic test_o1_response_drain();
    int unsigned held[2];
    int unsigned responses[$];
    longint      hold_end;
    longint      check_start;
    longint      worst[2];
    int unsigned windows;
    int unsigned short_windows;
    int unsigned requests_held;
    held[0] = interior_node();
    held[1] = NumNodes - 1 - interior_node();
    start_mesh(8, 300);
    foreach (held[h]) env.eject_hold[held[h] * 2] = 1;
    hold_end = cycle + 4000;

    // Requests first, so they back up toward the held nodes
    for (int n = 0; n < node_count; n++)
      foreach (held[h])
        if (n != held[h])
          for (int i = 0; i < 3; i++) void'(env.add_packet(n, held[h], 0, 9, 0));
    wait_cycles(500);

    // Responses between the held nodes and from everyone else, far above
    // what one eject channel takes, checked once they have backed up
    check_start = -1;
    worst = '{-1, -1};
    windows = 0;
    short_windows = 0;
    while (cycle < hold_end) begin
      int unsigned src;
      int unsigned dst;
      dst = held[$urandom_range(1)];
      src = $urandom_range(NumNodes - 1);
      if (src != dst && env.source_queue[src * 2 + 1].size() < 2)
        responses.push_back(env.add_packet(src, dst, 1, $urandom_range(MaxFlits, 1), $urandom_range(1)));
      wait_cycles(4);
      if (check_start < 0 && responses.size() != 0 && cycle >= env.packets[responses[0]].created + 1000) begin
        check_start = cycle;
        foreach (held[h]) window_base[held[h]] = response_flits[held[h]];
      end
      if (check_start >= 0 && cycle >= check_start + ResponseWindow) begin
        foreach (held[h]) response_window(held[h], responses, check_start, worst[h], windows, short_windows);
        check_start = cycle;
      end
    end

    // The requests were still backed up when the hold ended
    requests_held = 0;
    for (int unsigned id = 0; id < env.num_packets; id++)
      if (env.packets[id].msg_class == 0 && env.packets[id].state == PacketInNetwork) requests_held++;
    $display("responses offered during the hold: %0d, windows checked: %0d, below the guaranteed rate: %0d",
             responses.size(), windows, short_windows);
    $display("fewest response flits ejected in a window of %0d cycles: %0d at %s, %0d at %s, guaranteed %0d",
             ResponseWindow, worst[0], env.node_str(held[0]), worst[1], env.node_str(held[1]), ResponseFloor);
    $display("requests in the network at the end of the hold: %0d", requests_held);
    `SR_CHECK(windows >= 10, $sformatf("only %0d windows had enough responses waiting to be checked", windows));
    `SR_CHECK(requests_held >= 100, $sformatf("only %0d requests held in the network", requests_held));

    // Release, every packet of both classes then drains
    foreach (held[h]) env.eject_hold[held[h] * 2] = 0;
    drain(30000);
    finish_checks();
    `SR_CHECK(short_windows == 0, $sformatf("%0d windows ejected fewer than %0d response flits at a held node",
                                            short_windows, ResponseFloor));
  endtask

  // Response flits ejected at a held node in the window just ended. It counts
  // only when the node had more response flits waiting at the start than the
  // guarantee moves in the window.
  function automatic void response_window(int unsigned node, int unsigned responses[$], longint start,
                                          inout longint worst, inout int unsigned windows,
                                          inout int unsigned short_windows);
    longint waiting;
    longint ejected;
    waiting = 0;
    foreach (responses[i]) begin
      int unsigned id;
      id = responses[i];
      if (env.packets[id].dst != node || env.packets[id].injected < 0 || env.packets[id].injected >= start) continue;
      if (env.packets[id].delivered >= 0 && env.packets[id].delivered < start) continue;
      waiting += env.packets[id].flits;
    end
    ejected = response_flits[node] - window_base[node];
    window_base[node] = response_flits[node];
    if (waiting < ResponseFloor + MaxFlits) return;
    windows++;
    if (worst < 0 || ejected < worst) worst = ejected;
    if (ejected < ResponseFloor) begin
      short_windows++;
      $display("held node %s: %0d response flits ejected in cycles %0d to %0d with %0d waiting", env.node_str(node),
               ejected, start, cycle, waiting);
    end
  endfunction

  // Many sources to one destination in one class
  task automatic test_o2_many_to_one();
    int unsigned target;
    target = interior_node() + 1;
    start_mesh(8, 300);
    env.eject_ready_pct = 70;
    for (int round = 0; round < 4; round++)
      for (int n = 0; n < node_count; n++)
        if (n != target) void'(env.add_packet(n, target, 0, $urandom_range(17, 1), $urandom_range(1)));
    drain(40000);
    $display("packets delivered to %s: %0d", env.node_str(target), env.delivered_packets);
    finish_checks();
  endtask

  // Short packets queued in one input VC behind a head that cannot move
  task automatic test_o3_back_to_back();
    int unsigned middle;
    int unsigned src;
    int unsigned dst;
    int unsigned blocked[$];
    int unsigned queued[$];
    int unsigned behind;
    sr_coords_t  mid;
    middle = interior_node();
    src = neighbor_of(middle, 1);
    dst = neighbor_of(middle, 0);
    mid = node_coords(middle);
    start_mesh(8, 300);
    env.eject_hold[dst * 2] = 1;

    // Ordered packets keep candidate 0, so every one takes the same link VC
    // Nine-flit packets leave room behind the last one within the VC's pool share
    for (int i = 0; i < 4; i++) blocked.push_back(env.add_packet(src, dst, 0, 9, 1));
    for (int i = 0; i < 12; i++) begin
      sr_coords_t c;
      c = mid;
      case (i % 4)
        0: c[1] = mid[1] - 1;
        1: begin c[1] = mid[1] - 1; c[2] = mid[2] + 1; end
        2: c[2] = mid[2] + 1;
        default: c[2] = mid[2] - 1;
      endcase
      queued.push_back(env.add_packet(src, env.node_index(c), 0, (i % 2) + 1, 1));
    end
    wait_cycles(800);

    // The last long packet waits in the middle router with short ones behind it
    behind = 0;
    foreach (queued[i])
      if (env.packets[queued[i]].at_node == middle && env.packets[queued[i]].state == PacketInNetwork)
        behind++;
    $display("head of packet %0d at %s, %0d short packets queued behind it",
             blocked[3], env.node_str(env.packets[blocked[3]].at_node), behind);
    `SR_CHECK(env.packets[blocked[3]].at_node == middle &&
              env.packets[blocked[3]].state == PacketInNetwork,
              $sformatf("blocked head not formed at %s", env.node_str(middle)));
    `SR_CHECK(behind >= 2, $sformatf("only %0d short packets queued behind the blocked head", behind));

    env.eject_hold[dst * 2] = 0;
    drain(5000);
    finish_checks();
  endtask

  // Random eject ready and stalls everywhere at moderate load
  task automatic test_backpressure();
    start_mesh(16, 200);
    env.gen_flits_min = 1;
    env.gen_flits_max = MaxFlits;
    env.gen_load = 0.25;
    env.gen_queue_cap = 3;
    env.gen_ordered_pct = 30;
    env.eject_ready_pct = 60;
    env.eject_stall_pct = 30;
    env.inject_gap_pct = 20;
    env.e2e_timeout = 30000;
    env.gen_enable = 1;
    wait_cycles(3000);
    drain(30000);
    $display("delivered %0d packets, worst latency %0d cycles", env.delivered_packets, env.latency_max);
    finish_checks();
  endtask

  // Whole-mesh reset in mid-traffic, then traffic again
  task automatic test_reset_traffic();
    longint lost_before;
    start_mesh(16, 200);
    env.gen_flits_min = 1;
    env.gen_flits_max = MaxFlits;
    env.gen_load = 0.3;
    env.gen_ordered_pct = 30;
    env.eject_ready_pct = 80;
    env.gen_enable = 1;
    wait_cycles(1500);

    `SR_CHECK(env.in_network > 0, "no traffic in flight when reset is asserted");
    env.gen_enable = 0;
    reset_request = 1;
    links_down();
    wait_cycles(20);
    reset_request = 0;
    wait_cycles(1);
    links_up(12);
    wait_cycles(4);
    $display("first cycle with inject_ready_o high: %0d after reset release", first_ready - reset_release);
    `SR_CHECK(first_ready < 0 || first_ready - reset_release >= 1,
              "inject_ready_o high in the first cycle after reset");

    // New traffic only once every link has its credits and sideband word again
    wait_cycles(200);
    env.gen_enable = 1;

    lost_before = env.delivered_packets;
    wait_cycles(2000);
    `SR_CHECK(env.delivered_packets > lost_before, "no packet delivered after reset");
    drain(30000);
    finish_checks();
  endtask

  // FAULT TEST HELPERS

  function automatic int unsigned node_at(int unsigned x, int unsigned y, int unsigned z, int unsigned w);
    return x + Radix * (y + Radix * (z + (NumDims == 4 ? Radix * w : 0)));
  endfunction

  // Mesh up, management agent on, EPOCH and REMOVED interrupts enabled
  task automatic fault_start();
    longint last_run;
    start_mesh(16, 300);
    env.fault_mode = 1;
    env.e2e_timeout = 40000;
    for (int n = 0; n < node_count; n++) begin
      irq_enabled[n] = 4'b1001;
      apb_push(n, OpWrite, RegIrqEnable, 32'h9);
    end
    mgmt_poll = 1;
    wait_epoch(5000, last_run);
    $display("mesh running epoch %0d at cycle %0d", env.newest_epoch, cycle);
  endtask

  task automatic set_traffic(real load, int unsigned flits_min, int unsigned flits_max, int unsigned ordered_pct);
    env.gen_load = load;
    env.gen_flits_min = flits_min;
    env.gen_flits_max = flits_max;
    env.gen_ordered_pct = ordered_pct;
    env.gen_queue_cap = 4;
    env.gen_enable = 1;
  endtask

  function automatic bit all_running(sr_epoch_t epoch);
    for (int n = 0; n < node_count; n++)
      if (!env.node_dead[n] && run_epoch[n] != epoch) return 0;
    return 1;
  endfunction

  // Every live router runs the newest epoch and no newer one starts for
  // 200 cycles. Returns the cycle of the last router's run.
  task automatic wait_epoch(longint budget, output longint last_run);
    longint start;
    longint since;
    start = cycle;
    since = -1;
    forever begin
      if (all_running(env.newest_epoch)) begin
        if (since < 0) since = cycle;
        if (cycle - since >= 200) break;
      end else begin
        since = -1;
      end
      if (cycle - start > budget) begin
        int unsigned shown;
        shown = 0;
        for (int n = 0; n < node_count; n++)
          if (!env.node_dead[n] && run_epoch[n] != env.newest_epoch && shown++ < 8)
            $display("router %s runs epoch %0d, advertises %0d", env.node_str(n), run_epoch[n],
                     env.advertised[n]);
        sr_tb_log::fail($sformatf("routers not running epoch %0d %0d cycles after it started", env.newest_epoch,
                                  cycle - env.epoch_start_cycle[env.newest_epoch]));
      end
      wait_cycles(1);
    end
    last_run = 0;
    for (int n = 0; n < node_count; n++)
      if (!env.node_dead[n] && run_cycle[n] > last_run) last_run = run_cycle[n];
  endtask

  // Both ends of one link, the far end skew cycles later
  task automatic link_down(int unsigned n, int unsigned p, longint at, int skew);
    schedule_link(n, p, at, 1'b0);
    schedule_link(neighbor_of(n, p), p ^ 1, at + skew, 1'b0);
    $display("link %s port %0d down at cycle %0d, far end %0d later", env.node_str(n), p + 1, at, skew);
  endtask

  task automatic link_up_again(int unsigned n, int unsigned p, longint at, int skew);
    schedule_link(n, p, at, 1'b1);
    schedule_link(neighbor_of(n, p), p ^ 1, at + skew, 1'b1);
    $display("link %s port %0d up at cycle %0d, far end %0d later", env.node_str(n), p + 1, at, skew);
  endtask

  // Every link of the nodes drops in one cycle and their NIs stop
  task automatic nodes_fail(int unsigned nodes[$], longint at);
    while (cycle + 1 < at) wait_cycles(1);
    foreach (nodes[i]) begin
      env.node_stopped(nodes[i]);
      for (int p = 0; p < int'(NumNetPorts); p++)
        if (port_exists(nodes[i], p)) begin
          schedule_link(nodes[i], p, at, 1'b0);
          schedule_link(neighbor_of(nodes[i], p), p ^ 1, at, 1'b0);
        end
      $display("node %s fails at cycle %0d", env.node_str(nodes[i]), at);
    end
  endtask

  task automatic measure_epoch(string name, longint from_cycle, output longint took);
    longint last_run;
    wait_epoch(20000, last_run);
    took = last_run - from_cycle;
    $display("%s: every live router runs epoch %0d, %0d cycles after the fault", name, env.newest_epoch, took);
    sr_tb_log::measure({name, "_epoch_cycles"}, real'(took), "cycles", "3000");
  endtask

  // One plain read on each listed router, in parallel
  task automatic read_registers(int unsigned nodes[$], logic [11:0] addr, output logic [31:0] values[$]);
    int unsigned previous[$];
    values.delete();
    foreach (nodes[i]) begin
      previous.push_back(reads_done[nodes[i]]);
      apb_push(nodes[i], OpRead, addr, '0);
    end
    foreach (nodes[i]) begin
      while (reads_done[nodes[i]] == previous[i]) wait_cycles(1);
      values.push_back(apb_value[nodes[i]]);
      `SR_CHECK(!apb_value_error[nodes[i]],
                $sformatf("router %s: pslverr on a read of %h", env.node_str(nodes[i]), addr));
    end
  endtask

  task automatic agents_idle();
    for (int n = 0; n < node_count; n++)
      while (apb_ops[n].size() != 0) wait_cycles(1);
  endtask

  // Flit and error counters of one router against what the testbench saw
  task automatic check_counters(int unsigned n);
    int unsigned nodes[$];
    logic [31:0] values[$];
    nodes.push_back(n);
    for (int p = 1; p <= int'(NumNetPorts); p++) begin
      read_registers(nodes, RegFlitOut + 12'(8 * p), values);
      `SR_CHECK(values[0] == 32'(env.sent_count[n * MaxNetPorts + p - 1]),
                $sformatf("router %s FLIT_OUT[%0d] %0d, flits sent %0d", env.node_str(n), p, values[0],
                          env.sent_count[n * MaxNetPorts + p - 1]));
      read_registers(nodes, RegFlitIn + 12'(8 * p), values);
      `SR_CHECK(values[0] == 32'(env.received_count[n * MaxNetPorts + p - 1]),
                $sformatf("router %s FLIT_IN[%0d] %0d, flits received %0d", env.node_str(n), p, values[0],
                          env.received_count[n * MaxNetPorts + p - 1]));
    end
    for (int p = 0; p <= int'(NumNetPorts); p++) begin
      read_registers(nodes, RegErrors + 12'(4 * p), values);
      `SR_CHECK(values[0] == env.packet_records[n][p],
                $sformatf("router %s ERRORS[%0d] %0d, packet records read %0d", env.node_str(n), p, values[0],
                          env.packet_records[n][p]));
    end
  endtask

  // Drain what must arrive, let lost worms settle, read every record and
  // account for every packet
  task automatic fault_finish(string name, int unsigned counter_nodes[$]);
    longint      start;
    int unsigned lost;
    int unsigned poisoned;
    int unsigned all_nodes[$];
    logic [31:0] values[$];
    int unsigned missing_records;

    env.gen_enable = 0;
    start = cycle;
    while (env.outstanding > env.waived_count) begin
      if (cycle - start > 60000)
        sr_tb_log::fail($sformatf("drain: %0d packets outstanding after 60000 cycles",
                                  env.outstanding - env.waived_count));
      wait_cycles(1);
    end
    wait_cycles(2000);

    for (int n = 0; n < node_count; n++) begin
      all_nodes.push_back(n);
      apb_push(n, OpReadCount, RegRecordCount, '0);
    end
    mgmt_poll = 0;
    agents_idle();
    read_registers(all_nodes, RegRecordLost, values);
    foreach (values[n])
      `SR_CHECK(values[n] == 0, $sformatf("router %s: %0d records lost to overflow, so lost packets cannot be matched",
                                          env.node_str(n), values[n]));

    env.fault_accounting(lost, poisoned);
    sr_tb_log::measure({name, "_lost_packets"}, real'(lost), "packets", "none");
    sr_tb_log::measure({name, "_poisoned_packets"}, real'(poisoned), "packets", "none");

    // Every live router reported the epoch it runs, and raised EPOCH
    missing_records = 0;
    for (int n = 0; n < node_count; n++)
      if (!env.node_dead[n] && !epoch_record[n][run_epoch[n]]) begin
        if (missing_records++ < 4)
          $display("router %s runs epoch %0d without an epoch-change record for it", env.node_str(n), run_epoch[n]);
      end
    `SR_CHECK(missing_records == 0, $sformatf("%0d routers without an epoch-change record", missing_records));
    foreach (counter_nodes[i]) check_counters(counter_nodes[i]);
    finish_checks();
  endtask

  // FAULT TESTS

  // One link down at 50% offered load, time to the new epoch everywhere
  task automatic test_link_down(string name, int unsigned n, int unsigned p);
    longint      down_at;
    longint      took;
    int unsigned ends[$];
    fault_start();
    set_traffic(0.5, 9, 9, 20);
    wait_cycles(1500);
    down_at = cycle + 1;
    link_down(n, p, down_at, 3);
    wait_cycles(2);
    measure_epoch(name, down_at, took);
    wait_cycles(1500);
    ends.push_back(n);
    ends.push_back(neighbor_of(n, p));
    fault_finish(name, ends);
    `SR_CHECK(took <= 3000, $sformatf("new epoch everywhere %0d cycles after the link went down, target 3000", took));
  endtask

  // A link fails while the header of a worm crossing it is two hops past
  task automatic test_two_hops_past();
    int unsigned src;
    int unsigned dst;
    int unsigned id;
    int unsigned ends[$];
    longint      took;
    src = node_at(0, 1, 1, 0);
    dst = node_at(3, 1, 1, 0);
    fault_start();
    set_traffic(0.1, 1, 9, 0);
    wait_cycles(500);

    // The NI injects with gaps so that the worm spans three links
    env.inject_gap_pct = 70;
    id = env.add_packet(src, dst, 0, MaxFlits, 1);
    while (env.packets[id].hops < 3) begin
      if (env.packets[id].state == PacketDelivered) sr_tb_log::fail("worm arrived before its header was two hops past the link");
      wait_cycles(1);
    end
    $display("header of packet %0d two hops past the link at cycle %0d", id, cycle);
    link_down(src, 0, cycle + 1, 2);
    wait_cycles(2);
    measure_epoch("fault_header_two_hops_past", cycle, took);
    env.inject_gap_pct = 0;
    wait_cycles(1000);
    ends.push_back(src);
    ends.push_back(neighbor_of(src, 0));
    fault_finish("fault_header_two_hops_past", ends);
    `SR_CHECK(env.packets[id].affected && env.packets[id].reported && env.packets[id].cut,
              $sformatf("worm %0d: occupied %0d, reported %0d, cut or truncation record %0d", id,
                        env.packets[id].affected, env.packets[id].reported, env.packets[id].cut));
  endtask

  // The last hd hop into the destination is dead, so packets deroute in the last plane
  task automatic test_next_to_destination();
    int unsigned beside;
    int unsigned dst;
    int unsigned ids[$];
    int unsigned detours;
    int unsigned ends[$];
    longint      took;
    beside = node_at(1, 1, 1, 0);
    dst = node_at(1, 2, 1, 0);
    fault_start();
    set_traffic(0.2, 1, 9, 10);
    wait_cycles(1000);
    link_down(beside, 2, cycle + 1, 2);
    wait_cycles(2);
    measure_epoch("fault_next_to_destination", cycle, took);

    // y-only and z-then-y packets that reach the node beside the destination
    for (int i = 0; i < 8; i++) begin
      ids.push_back(env.add_packet(node_at(1, 0, 1, 0), dst, i % 2, (i % 3) * 4 + 1, i % 2));
      ids.push_back(env.add_packet(node_at(1, 0, (i % 2) * 2, 0), dst, (i + 1) % 2, 5, 0));
    end
    foreach (ids[i]) wait_delivered(ids[i], 8000);
    detours = 0;
    foreach (ids[i])
      if (env.packets[ids[i]].hops > env.mesh.manhattan(env.coords[env.packets[ids[i]].src], env.coords[dst]))
        detours++;
    $display("packets to %s that took a deroute: %0d of %0d", env.node_str(dst), detours, ids.size());
    `SR_CHECK(detours > 0, "no packet derouted around the dead link beside the destination");
    ends.push_back(beside);
    ends.push_back(dst);
    fault_finish("fault_next_to_destination", ends);
  endtask

  // A corner link, an edge link and a corner node, one after another
  task automatic test_edge_corner();
    int unsigned corner;
    int unsigned ends[$];
    int unsigned nodes[$];
    longint      took;
    corner = node_at(Radix - 1, Radix - 1, Radix - 1, 0);
    fault_start();
    set_traffic(0.3, 1, 17, 20);
    wait_cycles(1000);
    link_down(node_at(0, 0, 0, 0), 0, cycle + 1, 4);
    wait_cycles(2);
    measure_epoch("fault_edge_corner_link", cycle, took);
    wait_cycles(1000);
    link_down(node_at(Radix - 1, Radix - 1, 0, 0), 4, cycle + 1, 0);
    wait_cycles(2);
    measure_epoch("fault_edge_corner_edge", cycle, took);
    wait_cycles(1000);
    nodes.push_back(corner);
    nodes_fail(nodes, cycle + 2);
    wait_cycles(3);
    measure_epoch("fault_edge_corner_node", cycle, took);
    wait_cycles(1000);
    ends.push_back(node_at(0, 0, 0, 0));
    fault_finish("fault_edge_corner", ends);
  endtask

  // Two neighbors fail in the same cycle
  task automatic test_two_adjacent_nodes();
    int unsigned nodes[$];
    int unsigned ends[$];
    longint      took;
    longint      at;
    nodes.push_back(node_at(1, 1, 1, 0));
    nodes.push_back(node_at(1, 2, 1, 0));
    fault_start();
    set_traffic(0.3, 1, 17, 20);
    wait_cycles(1500);
    at = cycle + 2;
    nodes_fail(nodes, at);
    wait_cycles(3);
    measure_epoch("two_adjacent_nodes", at, took);
    wait_cycles(1500);
    ends.push_back(node_at(0, 1, 1, 0));
    fault_finish("two_adjacent_nodes", ends);
    `SR_CHECK(took <= 3000, $sformatf("new epoch everywhere %0d cycles after the nodes failed, target 3000", took));
  endtask

  // Ordered flows across a link that fails
  task automatic test_ordered_epoch_change();
    int unsigned sources[4];
    int unsigned targets[4];
    int unsigned fenced;
    int unsigned fences_before[NumNodes];
    int unsigned ends[$];
    longint      down_at;
    longint      took;
    sources = '{node_at(0, 1, 1, 0), node_at(1, 1, 1, 0), node_at(0, 1, 1, 0), node_at(0, 1, 2, 0)};
    targets = '{node_at(3, 1, 1, 0), node_at(3, 2, 2, 0), node_at(2, 0, 1, 0), node_at(3, 1, 2, 0)};
    fault_start();
    set_traffic(0.15, 1, 9, 0);
    for (int n = 0; n < node_count; n++) fences_before[n] = env.fence_count[n];
    down_at = cycle + 1500;
    while (cycle < down_at + 3000) begin
      if (cycle == down_at) link_down(node_at(1, 1, 1, 0), 0, cycle + 1, 3);
      if (cycle == down_at - 1000) link_down(node_at(1, 1, 2, 0), 0, cycle + 1, 3);
      foreach (sources[i])
        if (env.source_queue[sources[i] * 2 + i % 2].size() < 2)
          void'(env.add_packet(sources[i], targets[i], i % 2, $urandom_range(9, 1), 1));
      wait_cycles(1);
    end
    took = 0;
    fenced = 0;
    for (int n = 0; n < node_count; n++) if (env.fence_count[n] < fences_before[n] + 2) fenced++;
    $display("routers that did not raise epoch_change_o once per fault: %0d", fenced);
    `SR_CHECK(fenced == 0, $sformatf("%0d routers did not raise epoch_change_o once per fault", fenced));
    ends.push_back(node_at(1, 1, 1, 0));
    fault_finish("ordered_epoch_change", ends);
  endtask

  // The link drops at each flit position of worms of 1, 2, 5 and 17 flits,
  // with the flit unsent on the pins or lost on the wire
  task automatic test_every_flit();
    int unsigned a;
    int unsigned b;
    int unsigned dst;
    int unsigned lengths[4];
    int unsigned episodes;
    int unsigned ends[$];
    longint      took;
    a = interior_node();
    b = neighbor_of(a, 0);
    dst = (Radix > 3) ? neighbor_of(b, 0) : b;
    lengths = '{1, 2, 5, 17};
    episodes = 0;
    fault_start();
    set_traffic(0.1, 1, 9, 0);
    foreach (lengths[l])
      for (int index = 0; index < int'(lengths[l]); index++) begin
        if (lengths[l] == 17 && !(index <= 1 || index == 8 || index >= 15)) continue;
        for (int mode = 0; mode < 2; mode++) begin
          int unsigned id;
          longint      start;
          id = env.add_packet(a, dst, (index + mode) % 2, lengths[l], 1);
          arm_cut(a, 0, id, index, mode, 2);
          start = cycle;
          while (cut_armed[a][0]) begin
            if (cycle - start > 5000)
              sr_tb_log::fail($sformatf("flit %0d of packet %0d never reached the link", index, id));
            wait_cycles(1);
          end
          $display("episode %0d: %0d-flit packet %0d, flit %0d, %s", episodes, lengths[l], id, index,
                   mode == 0 ? "unsent on the pins" : "lost on the wire");
          measure_epoch($sformatf("every_flit_down_%0d", episodes), cut_cycle[a][0], took);
          link_up_again(a, 0, cycle + 5, 7);
          wait_cycles(20);
          measure_epoch($sformatf("every_flit_up_%0d", episodes), cycle - 15, took);
          episodes++;
        end
      end
    ends.push_back(a);
    ends.push_back(b);
    fault_finish("link_down_every_flit", ends);
  endtask

  // Link flaps with skewed edges at both ends
  task automatic test_link_flap();
    int unsigned a;
    int unsigned b;
    int unsigned ends[$];
    longint      took;
    longint      sent_before;
    a = interior_node();
    b = neighbor_of(a, 2);
    fault_start();
    set_traffic(0.3, 1, 17, 20);
    wait_cycles(1000);

    // Down, then up with the far end 8 cycles late
    link_down(a, 2, cycle + 1, 3);
    wait_cycles(300);
    link_up_again(a, 2, cycle + 1, 8);
    wait_cycles(10);
    measure_epoch("link_flap_far_late", cycle - 9, took);
    flap_traffic(a, 2);

    // Down, then up with the far end 12 cycles early
    link_down(b, 3, cycle + 1, 5);
    wait_cycles(400);
    link_up_again(a, 2, cycle + 13, -12);
    wait_cycles(15);
    measure_epoch("link_flap_far_early", cycle - 14, took);
    flap_traffic(a, 2);

    // A bounce shorter than labeling, with worms in the buffers
    link_down(a, 2, cycle + 1, 2);
    link_up_again(a, 2, cycle + 25, 12);
    wait_cycles(40);
    measure_epoch("link_flap_bounce", cycle - 39, took);
    flap_traffic(a, 2);

    ends.push_back(a);
    ends.push_back(b);
    fault_finish("link_flap_skewed", ends);
  endtask

  // After a flap the link carries flits in both directions again
  task automatic flap_traffic(int unsigned a, int unsigned p);
    int unsigned b;
    int unsigned there;
    int unsigned back;
    longint      sent_there;
    longint      sent_back;
    b = neighbor_of(a, p);
    sent_there = env.sent_count[a * MaxNetPorts + p];
    sent_back = env.sent_count[b * MaxNetPorts + (p ^ 1)];
    there = env.add_packet(a, b, 0, 9, 1);
    back = env.add_packet(b, a, 1, 9, 1);
    wait_delivered(there, 5000);
    wait_delivered(back, 5000);
    `SR_CHECK(env.sent_count[a * MaxNetPorts + p] > sent_there && env.sent_count[b * MaxNetPorts + (p ^ 1)] > sent_back,
              "no flit crossed the link in both directions after it came back up");
  endtask

  // Node removal through REMOVAL in mid-traffic
  task automatic test_node_removal();
    int unsigned node;
    int unsigned nodes[$];
    int unsigned ends[$];
    logic [31:0] values[$];
    longint      start;
    longint      took;
    node = interior_node();
    nodes.push_back(node);
    fault_start();
    set_traffic(0.3, 1, 17, 20);
    wait_cycles(1500);
    start = cycle;
    env.node_removing(node);
    env.set_node_removed(node, 1'b1);
    apb_push(node, OpWrite, RegRemoval, 32'h1);
    measure_epoch("node_removal", start, took);

    // Complete bit with its interrupt
    forever begin
      read_registers(nodes, RegRemoval, values);
      if (values[0][1]) break;
      if (cycle - start > 20000) sr_tb_log::fail("REMOVAL bit 1 not set 20000 cycles after the command");
      wait_cycles(20);
    end
    `SR_CHECK(values[0][0], "REMOVAL command bit reads zero");
    sr_tb_log::measure("node_removal_complete_cycles", real'(cycle - start), "cycles", "none");
    wait_cycles(10);
    `SR_CHECK(removed_irq[node], "REMOVED interrupt not seen when the removal completed");
    wait_cycles(1000);
    ends.push_back(node);
    fault_finish("node_removal_mid_traffic", ends);
  endtask

  // A second link fails while the first one's epoch labels, or drains
  task automatic test_second_trigger(bit during_drain);
    int unsigned generation_before;
    int unsigned ends[$];
    longint      down_at;
    longint      took;
    string       name;
    name = during_drain ? "trigger_during_drain" : "trigger_during_labeling";
    fault_start();
    set_traffic(0.3, 1, 17, 20);
    wait_cycles(1000);
    generation_before = env.generation;
    down_at = cycle + 1;
    link_down(interior_node(), 0, down_at, 2);
    if (during_drain) begin
      epoch_watch = 1;
      draining_seen = 0;
      while (!draining_seen) begin
        if (cycle - down_at > 5000) sr_tb_log::fail("no router seen draining 5000 cycles after the first fault");
        wait_cycles(1);
      end
      epoch_watch = 0;
    end else begin
      wait_cycles(40);
      `SR_CHECK(env.generation > generation_before, "first fault started no epoch within 40 cycles");
    end
    $display("second fault at cycle %0d, %0d cycles after the first", cycle + 1, cycle + 1 - down_at);
    link_down(node_at(0, 0, 1, 0), 2, cycle + 1, 2);
    wait_cycles(2);
    measure_epoch(name, down_at, took);
    `SR_CHECK(env.generation >= generation_before + 2,
              $sformatf("the two faults started %0d epochs, expected at least 2", env.generation - generation_before));
    wait_cycles(1000);
    ends.push_back(interior_node());
    fault_finish(name, ends);
  endtask

  // Uniform sweep as in the fault-free test with three nodes down. Accepted
  // throughput is per live node, against the same bisection bound.
  task automatic test_three_faulty_nodes();
    real         loads[8] = '{0.20, 0.30, 0.40, 0.45, 0.50, 0.55, 0.60, 0.70};
    int unsigned nodes[$];
    int unsigned live;
    real         accepted[8];
    real         peak;
    real         peak_load;
    longint      took;
    longint      window;
    window = 2000;
    nodes.push_back(node_at(1, 1, 1, 0));
    nodes.push_back(node_at(2, 2, 2, 0));
    nodes.push_back(node_at(0, 3, 2, 0));
    live = NumNodes - nodes.size();
    fault_start();
    nodes_fail(nodes, cycle + 2);
    wait_cycles(3);
    measure_epoch("three_faulty_nodes_3d", cycle, took);
    wait_cycles(500);

    env.gen_flits_min = 9;
    env.gen_flits_max = 9;
    env.gen_queue_cap = 0;
    env.gen_ordered_pct = 0;
    peak = 0.0;
    peak_load = 0.0;
    foreach (loads[i]) begin
      longint start;
      env.gen_load = loads[i];
      env.window_start = cycle + 1000;
      env.window_end = env.window_start + window;
      env.window_flits = 0;
      env.window_offered = 0;
      env.delivered_packets = 0;
      env.gen_enable = 1;
      wait_cycles(1000 + window);
      env.gen_enable = 0;
      start = cycle;
      while (env.outstanding > env.waived_count) begin
        if (cycle - start > 60000) sr_tb_log::fail("drain after a load point did not finish in 60000 cycles");
        wait_cycles(1);
      end
      accepted[i] = real'(env.window_flits) / real'(live * window);
      $display("load %0.2f: offered %0.4f accepted %0.4f per live node, delivered %0d packets", loads[i],
               real'(env.window_offered) / real'(live * window), accepted[i], env.delivered_packets);
      if (accepted[i] > peak) begin
        peak = accepted[i];
        peak_load = loads[i];
      end
    end
    fault_finish("three_faulty_nodes_3d", nodes);

    // Stated only after the lost packets, records and counters have been checked
    foreach (loads[i])
      sr_tb_log::measure($sformatf("three_faulty_nodes_3d_accepted_%0.2f", loads[i]), accepted[i],
                         "of_bisection_bound", "none");
    $display("peak accepted %0.4f at offered load %0.2f", peak, peak_load);
    sr_tb_log::measure("three_faulty_nodes_3d_throughput", peak, "of_bisection_bound", "0.45");
    `SR_CHECK(peak >= 0.45, $sformatf("[throughput] peak accepted throughput %0.4f of the bisection bound, target 0.45",
                                      peak));
  endtask

  // SINGLE ROUTER RESET TESTS

  // One interior router is reset alone in mid-traffic, first for longer than
  // its neighbors take to label the link drop and then briefly
  task automatic test_router_reset_alone(string name);
    int unsigned router;
    int unsigned nodes[$];
    int unsigned none[$];
    router = interior_node();
    fault_start();
    set_traffic(0.3, 1, MaxFlits, 20);
    wait_cycles(1500);
    reset_episode($sformatf("%s_long", name), router, 400, ApbFirstRead);
    wait_cycles(1000);
    reset_episode($sformatf("%s_short", name), router, 40, ApbHeldWrite);
    traffic_resumes(router);
    fault_finish(name, none);
    for (int n = 0; n < node_count; n++) nodes.push_back(n);
    check_counters_since_reset(nodes);
    reset_loss_check(name);
  endtask

  task automatic reset_episode(string name, int unsigned n, longint length, reset_apb_e apb);
    int unsigned generation_before;
    int unsigned nodes[$];
    logic [31:0] values[$];
    longint      took;
    nodes.push_back(n);

    // Agent idle, then the reset
    poll_paused[n] = 1;
    while (apb_ops[n].size() != 0 || apb_phase[n] != 0) wait_cycles(1);
    `SR_CHECK(env.in_network > 0, "no traffic in flight when the router reset is asserted");
    generation_before = env.generation;
    reset_apb[n] = apb;
    reset_at[n] = cycle + 2;
    release_at[n] = reset_at[n] + length;

    // An unordered head waits on each class when the reset ends, because the
    // router holds ordered heads while epoch_change_o is high
    while (cycle < release_at[n] - 4) wait_cycles(1);
    for (int c = 0; c < 2; c++)
      if (env.inject_id[n * 2 + c] < 0) begin
        int unsigned id;
        id = env.add_packet(n, env.random_dst(n), c, $urandom_range(MaxFlits, 1), 0);
        void'(env.source_queue[n * 2 + c].pop_back());
        env.source_queue[n * 2 + c].push_front(id);
      end
    while (cycle <= release_at[n] + 1) wait_cycles(1);

    // Identity and a RW register right after the first-cycle access
    if (apb == ApbFirstRead) begin
      read_registers(nodes, RegIrqEnable, values);
      `SR_CHECK(values[0] == '0, $sformatf("router %s: IRQ_ENABLE %h after reset, reset value 0", env.node_str(n),
                                           values[0]));
      irq_enabled[n] = IrqEnableValue[3:0];
      apb_push(n, OpWrite, RegIrqEnable, IrqEnableValue);
      read_registers(nodes, RegIrqEnable, values);
      `SR_CHECK(values[0] == IrqEnableValue,
                $sformatf("router %s: IRQ_ENABLE %h after writing %h", env.node_str(n), values[0], IrqEnableValue));
    end else begin
      read_registers(nodes, RegIrqEnable, values);
      `SR_CHECK(values[0] == IrqEnableValue,
                $sformatf("router %s: IRQ_ENABLE %h after a write held through reset, expected %h", env.node_str(n),
                          values[0], IrqEnableValue));
      read_registers(nodes, RegId, values);
      `SR_CHECK(values[0] == IdValue, $sformatf("router %s: ID %h, expected %h", env.node_str(n), values[0], IdValue));
    end

    // Every router runs the newest epoch again, the reset router included
    measure_epoch(name, release_at[n], took);
    `SR_CHECK(took <= 3000, $sformatf("%s: new epoch everywhere %0d cycles after the reset ended, target 3000", name,
                                      took));
    `SR_CHECK(rejoin_run[n] >= 0, $sformatf("router %s ran no epoch after reset", env.node_str(n)));
    `SR_CHECK(env.generation >= generation_before + 2,
              $sformatf("%s: %0d epochs started, expected one for the link drop and one for the rise", name,
                        env.generation - generation_before));
    `SR_CHECK(change_low[n] < 0 || change_low[n] > rejoin_run[n],
              $sformatf("router %s: epoch_change_o low in cycle %0d, before its first run in cycle %0d",
                        env.node_str(n), change_low[n], rejoin_run[n]));

    // The heads offered in the first cycle after reset are taken after the
    // router has run its epoch, and delivered once
    for (int c = 0; c < 2; c++) begin
      longint start;
      start = cycle;
      while (first_take[n][c] < 0) begin
        if (cycle - start > 10000)
          sr_tb_log::fail($sformatf("router %s: head offered on class %0d after reset not taken", env.node_str(n), c));
        wait_cycles(1);
      end
      $display("router %s class %0d: packet %0d offered from cycle %0d, taken in cycle %0d, first run in cycle %0d",
               env.node_str(n), c, first_offer[n][c], release_at[n], first_take[n][c], rejoin_run[n]);
      `SR_CHECK(first_take_id[n][c] == first_offer[n][c],
                $sformatf("router %s class %0d: took packet %0d, offered %0d", env.node_str(n), c,
                          first_take_id[n][c], first_offer[n][c]));
      `SR_CHECK(first_take[n][c] > rejoin_run[n],
                $sformatf("router %s class %0d: head taken in cycle %0d, before the first run in cycle %0d",
                          env.node_str(n), c, first_take[n][c], rejoin_run[n]));
      wait_delivered(first_offer[n][c], 8000);
    end
    reset_apb[n] = ApbIdle;
  endtask

  // Flits cross every port of the router in both directions again, and its
  // own NI sends and receives
  task automatic traffic_resumes(int unsigned n);
    longint      sent[NumNetPorts];
    longint      received[NumNetPorts];
    longint      from;
    int unsigned injected;
    int unsigned delivered;
    from = cycle;
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      sent[p] = env.sent_count[n * MaxNetPorts + p];
      received[p] = env.received_count[n * MaxNetPorts + p];
    end
    wait_cycles(1500);
    for (int p = 0; p < int'(NumNetPorts); p++)
      `SR_CHECK(env.sent_count[n * MaxNetPorts + p] > sent[p] && env.received_count[n * MaxNetPorts + p] > received[p],
                $sformatf("router %s port %0d: %0d flits sent and %0d received in 1500 cycles after the reset",
                          env.node_str(n), p + 1, env.sent_count[n * MaxNetPorts + p] - sent[p],
                          env.received_count[n * MaxNetPorts + p] - received[p]));
    injected = 0;
    delivered = 0;
    for (int unsigned id = 0; id < env.num_packets; id++)
      if (env.packets[id].state == PacketDelivered && env.packets[id].injected >= from) begin
        if (env.packets[id].src == n) injected++;
        if (env.packets[id].dst == n) delivered++;
      end
    $display("router %s after reset: %0d packets from its NI and %0d to it delivered in 1500 cycles", env.node_str(n),
             injected, delivered);
    `SR_CHECK(injected > 0 && delivered > 0,
              $sformatf("router %s: %0d packets from it and %0d to it delivered after reset", env.node_str(n), injected,
                        delivered));
  endtask

  // Flit and error counters of every listed router against the monitors,
  // counted from the router's last reset
  task automatic check_counters_since_reset(int unsigned nodes[$]);
    logic [31:0] values[$];
    int unsigned wrong;
    wrong = 0;
    for (int p = 1; p <= int'(NumNetPorts); p++) begin
      read_registers(nodes, RegFlitOut + 12'(8 * p), values);
      foreach (nodes[i]) begin
        longint expected;
        expected = env.sent_count[nodes[i] * MaxNetPorts + p - 1] - base_sent[nodes[i]][p-1];
        `SR_CHECK(values[i] == 32'(expected), $sformatf("router %s FLIT_OUT[%0d] %0d, flits sent %0d",
                                                        env.node_str(nodes[i]), p, values[i], expected));
      end
      read_registers(nodes, RegFlitIn + 12'(8 * p), values);
      foreach (nodes[i]) begin
        longint expected;
        expected = env.received_count[nodes[i] * MaxNetPorts + p - 1] - base_received[nodes[i]][p-1];
        `SR_CHECK(values[i] == 32'(expected), $sformatf("router %s FLIT_IN[%0d] %0d, flits received %0d",
                                                        env.node_str(nodes[i]), p, values[i], expected));
      end
    end
    for (int p = 0; p <= int'(NumNetPorts); p++) begin
      read_registers(nodes, RegErrors + 12'(4 * p), values);
      foreach (nodes[i]) begin
        int unsigned expected;
        expected = env.packet_records[nodes[i]][p] - base_records[nodes[i]][p];
        `SR_CHECK(values[i] == expected, $sformatf("router %s ERRORS[%0d] %0d, packet records read %0d",
                                                   env.node_str(nodes[i]), p, values[i], expected));
      end
    end
    $display("counters of %0d routers checked", nodes.size());
  endtask

  // No packet that was lost in a reset shows up later
  task automatic reset_loss_check(string name);
    int unsigned seen;
    seen = 0;
    foreach (reset_lost[i])
      if (env.packets[reset_lost[i]].state == PacketDelivered || env.packets[reset_lost[i]].state == PacketPoisoned) begin
        $display("packet %0d was in the router or on its wire at reset and arrived as %s", reset_lost[i],
                 env.packets[reset_lost[i]].state.name());
        seen++;
      end
    sr_tb_log::measure({name, "_lost_in_reset"}, real'(reset_lost.size()), "packets", "none");
    `SR_CHECK(seen == 0, $sformatf("%0d packets lost in the reset arrived later", seen));
  endtask

  // JOINING PARTS

  function automatic bit low_part(int unsigned n);
    return coord_of(n, NumDims - 1) < Radix / 2;
  endfunction

  // Every router idle on one epoch of its group, its words showing that epoch, for hold
  // cycles in a row. With split set each part is a group of its own, else the whole mesh.
  task automatic wait_settled(bit split, longint budget, int unsigned hold, string failure,
                              output sr_epoch_t low_epoch, output sr_epoch_t high_epoch);
    longint start;
    longint since;
    start = cycle;
    since = -1;
    forever begin
      bit settled;
      settled = 1;
      low_epoch = run_epoch[0];
      high_epoch = split ? run_epoch[node_count - 1] : low_epoch;
      for (int n = 0; n < node_count; n++)
        if (run_epoch[n] != (low_part(n) ? low_epoch : high_epoch) || env.advertised[n] != run_epoch[n] ||
            !env.calm_now[n])
          settled = 0;
      if (settled) begin
        if (since < 0) since = cycle;
        if (cycle - since >= hold) break;
      end else begin
        since = -1;
      end
      if (cycle - start > budget) begin
        int unsigned shown;
        shown = 0;
        for (int n = 0; n < node_count; n++)
          if (run_epoch[n] != (low_part(n) ? low_epoch : high_epoch) && shown++ < 8)
            $display("router %s runs epoch %0d, advertises %0d", env.node_str(n), run_epoch[n], env.advertised[n]);
        sr_tb_log::fail(failure);
      end
      wait_cycles(1);
    end
  endtask

  // Every router of each part on one epoch of its part for 300 cycles
  task automatic wait_parts(longint budget, output sr_epoch_t low_epoch, output sr_epoch_t high_epoch);
    wait_settled(1, budget, 300, $sformatf("parts not settled on one epoch each %0d cycles after cycle %0d", budget, cycle),
                 low_epoch, high_epoch);
  endtask

  // Every router on one epoch for 200 cycles, the cycle of the last run returned
  task automatic wait_joined(longint budget, output sr_epoch_t epoch, output longint last_run);
    sr_epoch_t same;
    wait_settled(0, budget, 200, $sformatf("parts not on one epoch %0d cycles after the join", budget), epoch, same);
    last_run = 0;
    for (int n = 0; n < node_count; n++) if (run_cycle[n] > last_run) last_run = run_cycle[n];
  endtask

  // The mesh is cut across its last dimension, the low part is moved on by
  // OVERRIDE writes until it runs distance epochs after the high part, and
  // every link of the seam comes back up under traffic
  task automatic test_join(string name, int unsigned distance);
    int unsigned dim;
    int unsigned seam[$];
    int unsigned writer;
    int unsigned override_bit;
    logic [31:0] override_value;
    int unsigned steps;
    bit          link_fault_used;
    sr_epoch_t   low_epoch;
    sr_epoch_t   high_epoch;
    sr_epoch_t   joined_epoch;
    longint      join_at;
    longint      last_run;
    longint      took;
    int unsigned none[$];

    dim = NumDims - 1;
    for (int n = 0; n < node_count; n++)
      if (coord_of(n, dim) == Radix / 2 - 1) seam.push_back(n);
    writer = seam[seam.size() / 2];
    override_bit = 2 * dim;
    override_value = '0;
    steps = 0;
    link_fault_used = 0;

    fault_start();
    env.epoch_order_check = 1;

    // Cut
    foreach (seam[i]) link_down(seam[i], 2 * dim, cycle + 1 + $urandom_range(4), $urandom_range(3));
    wait_cycles(20);
    wait_parts(6000, low_epoch, high_epoch);
    $display("%s: cut, low part on epoch %0d, high part on epoch %0d", name, low_epoch, high_epoch);

    // Move the low part on. A write that changes OVERRIDE is one trigger, and
    // the bit names a neighbor whose link is down, so the labels stay those
    // of the cut. An odd step count takes one more link of the low part down.
    while (4'(low_epoch - high_epoch) != 4'(distance)) begin
      int unsigned needed;
      needed = 4'(4'(distance) - 4'(low_epoch - high_epoch));
      if (steps++ > 24) sr_tb_log::fail($sformatf("low part not moved %0d epochs on", distance));
      if (needed % 2 == 1 && override_value == '0 && !link_fault_used) begin
        link_fault_used = 1;
        link_down(node_at(1, 1, 0, 0), 0, cycle + 1, 2);
        wait_cycles(20);
      end else begin
        override_value[override_bit] = ~override_value[override_bit];
        apb_push(writer, OpWrite, RegOverride, override_value);
      end
      wait_cycles(40);
      wait_parts(6000, low_epoch, high_epoch);
      $display("%s: low part on epoch %0d, high part on epoch %0d", name, low_epoch, high_epoch);
    end
    `SR_CHECK(override_value == '0, "OVERRIDE left set before the join");
    sr_tb_log::measure({name, "_epoch_distance"}, real'(4'(low_epoch - high_epoch)), "epochs",
                       $sformatf("%0d", distance));

    // Traffic inside each part, then the seam comes up
    env.gen_split_dim = int'(dim);
    env.gen_split_at = Radix / 2;
    set_traffic(0.3, 1, MaxFlits, 20);
    wait_cycles(1000);
    join_at = cycle + 1;
    foreach (seam[i]) link_up_again(seam[i], 2 * dim, join_at + $urandom_range(4), $urandom_range(12));
    wait_cycles(30);
    wait_joined(20000, joined_epoch, last_run);
    took = last_run - join_at;
    $display("%s: every router runs epoch %0d, %0d cycles after the seam came up", name, joined_epoch, took);
    sr_tb_log::measure({name, "_epoch_cycles"}, real'(took), "cycles", "3000");
    `SR_CHECK(took <= 3000, $sformatf("one epoch everywhere %0d cycles after the join, target 3000", took));

    // Traffic across the seam
    env.gen_split_dim = -1;
    wait_cycles(3000);
    fault_finish(name, none);
  endtask

  // FAR FACE TURN

  // Streams in the last plane's inc network run along row top - 2 onto the
  // far face towards the far top corner, and the hd+ link out of the far
  // face node of that row fails under them. Heads that were routed onto the
  // face before the labels changed can only turn back along the ld- port.
  task automatic test_far_face_turn();
    int unsigned last;
    int unsigned ld;
    int unsigned hd;
    int unsigned columns;
    int unsigned none[$];
    longint      took;
    last = NumDims - 2;
    ld = (NumDims == 3) ? 2 : 3;
    hd = (NumDims == 3) ? 1 : 2;
    columns = Radix;
    fault_start();
    set_traffic(0.1, 1, 9, 0);

    for (int column = 0; column < int'(columns); column++) begin
      int unsigned turn_node;
      int unsigned corner;
      int unsigned sources[$];
      longint      fail_at;
      turn_node = column + (Radix - 3) * Radix ** hd + (Radix - 1) * Radix ** ld;
      corner = column + (Radix - 1) * Radix ** hd + (Radix - 1) * Radix ** ld;
      for (int z = 0; z + 1 < int'(Radix); z++) sources.push_back(column + (Radix - 3) * Radix ** hd + z * Radix ** ld);
      fail_at = cycle + 400 + $urandom_range(40);
      while (cycle < fail_at + 600) begin
        if (cycle == fail_at) link_down(turn_node, 2 * hd, cycle + 1, $urandom_range(3));
        foreach (sources[i])
          for (int c = 0; c < 2; c++)
            if (env.source_queue[sources[i] * 2 + c].size() < 2)
              void'(env.add_packet(sources[i], corner, c, $urandom_range(9, 1), 1'b0));
        wait_cycles(1);
      end
      measure_epoch($sformatf("far_face_turn_column%0d_down", column), fail_at, took);
      link_up_again(turn_node, 2 * hd, cycle + 1, $urandom_range(3));
      wait_cycles(20);
      measure_epoch($sformatf("far_face_turn_column%0d_up", column), fail_at, took);
      $display("far face turns after column %0d: %0d", column, env.far_face_turns);
    end

    fault_finish("mesh_far_face_turn", none);
    sr_tb_log::measure("far_face_turns", real'(env.far_face_turns), "heads", "at least 1");
    `SR_CHECK(env.far_face_turns > 0, "no head turned back at the far face in row top - 2");
  endtask

  // NODE REMOVAL WITH HEADS ALLOCATED TOWARD THE NODE

  function automatic void removal_watch();
    if (removal_seen < 0 || cycle <= removal_seen) return;
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      if (flit_in[removal_node][p].valid && link_up[removal_node][p]) begin
        if (removal_late_in++ < 4)
          $display("router %s: flit (head %0d, id %0d) arrives on port %0d after removal complete, cycle %0d",
                   env.node_str(removal_node), flit_in[removal_node][p].head,
                   flit_in[removal_node][p].head ? flit_in[removal_node][p].data[HeadPayloadLsb+:IdWidth] :
                                                   flit_in[removal_node][p].data[IdWidth-1:0], p + 1, cycle);
      end
      if (flit_out[removal_node][p].valid && link_up[removal_node][p]) begin
        if (removal_late_out++ < 4)
          $display("router %s: flit sent on port %0d after removal complete, cycle %0d",
                   env.node_str(removal_node), p + 1, cycle);
      end
    end
    for (int c = 0; c < 2; c++)
      if (eject_valid[removal_node][c] && removal_late_eject++ < 4)
        $display("router %s: flit ejected on class %0d after removal complete, cycle %0d",
                 env.node_str(removal_node), c, cycle);
  endfunction

  // Long worms cross the node in every dimension while their destinations
  // stall, so its neighbors hold output VCs and heads toward it when the
  // removal starts. Once bit 1 reads set nothing may reach or leave it.
  task automatic test_removal_allocated();
    int unsigned node;
    int unsigned nodes[$];
    int unsigned sources[$];
    int unsigned targets[$];
    int unsigned none[$];
    int unsigned lost;
    logic [31:0] values[$];
    longint      start;
    longint      took;
    longint      stop;
    int unsigned reads_before;
    node = interior_node();
    reads_before = 0;
    nodes.push_back(node);
    for (int d = 0; d < int'(NumDims); d++) begin
      int unsigned low;
      int unsigned high;
      low = node - coord_of(node, d) * Radix ** d;
      high = low + (Radix - 1) * Radix ** d;
      sources.push_back(low);
      targets.push_back(high);
      sources.push_back(high);
      targets.push_back(low);
    end
    fault_start();
    set_traffic(0.2, 1, MaxFlits, 0);
    env.eject_stall_pct = 30;
    start = -1;
    stop = cycle + 6000;

    while (cycle < stop) begin
      foreach (sources[i])
        if (env.source_queue[sources[i] * 2 + i % 2].size() < 2)
          void'(env.add_packet(sources[i], targets[i], i % 2, $urandom_range(MaxFlits, 9), 1'b0));
      if (start < 0 && cycle >= stop - 4500) begin
        start = cycle;
        reads_before = reads_done[node];
        env.node_removing(node);
        env.set_node_removed(node, 1'b1);
        apb_push(node, OpWrite, RegRemoval, 32'h1);
        $display("removal of router %s commanded at cycle %0d", env.node_str(node), cycle);
      end
      if (start >= 0 && removal_seen < 0 && cycle % 16 == 0 && apb_ops[node].size() == 0)
        apb_push(node, OpRead, RegRemoval, '0);
      if (start >= 0 && removal_seen < 0 && reads_done[node] != reads_before && apb_value[node][1]) begin
        removal_node = node;
        removal_seen = cycle;
        $display("router %s: REMOVAL bit 1 read set at cycle %0d", env.node_str(node), cycle);
        sr_tb_log::measure("removal_allocated_complete_cycles", real'(cycle - start), "cycles", "none");
      end
      wait_cycles(1);
    end
    if (removal_seen < 0) sr_tb_log::fail("REMOVAL bit 1 not set 4500 cycles after the command");
    env.eject_stall_pct = 0;
    wait_epoch(20000, took);

    fault_finish("mesh_removal_allocated", none);
    lost = 0;
    for (int unsigned id = 0; id < env.num_packets; id++)
      if (!env.packets[id].excluded && env.packets[id].state != PacketDelivered) begin
        if (lost++ < 4)
          $display("packet %0d from %s to %s not delivered whole", id, env.node_str(env.packets[id].src),
                   env.node_str(env.packets[id].dst));
      end
    sr_tb_log::measure("removal_allocated_late_flits", real'(removal_late_in + removal_late_out + removal_late_eject),
                       "flits", "0");
    `SR_CHECK(removal_late_in == 0, $sformatf("%0d flits reached the removed router after completion", removal_late_in));
    `SR_CHECK(removal_late_out == 0, $sformatf("%0d flits left the removed router after completion", removal_late_out));
    `SR_CHECK(removal_late_eject == 0,
              $sformatf("%0d flits ejected at the removed router after completion", removal_late_eject));
    `SR_CHECK(lost == 0, $sformatf("%0d packets not to the removed router were lost", lost));
  endtask

  // Flit and error counters of every router after a traffic run
  task automatic test_counters(string name);
    int unsigned nodes[$];
    int unsigned none[$];
    fault_start();
    set_traffic(0.3, 1, MaxFlits, 20);
    env.eject_ready_pct = 80;
    wait_cycles(3000);
    fault_finish(name, none);
    for (int n = 0; n < node_count; n++) nodes.push_back(n);
    check_counters_since_reset(nodes);
  endtask

  // PIN WATCH

  function automatic void pin_watch();
    foreach (watch_node[i])
      if (flit_out[watch_node[i]][watch_port[i]].valid)
        watched.push_back('{cycle, watch_node[i], watch_port[i], flit_out[watch_node[i]][watch_port[i]],
                            link_up[watch_node[i]][watch_port[i]]});
    if (word_node < 0) return;
    for (int p = 0; p < int'(NumNetPorts); p++)
      if (sideband_out[word_node][p].valid) begin
        last_word = sideband_out[word_node][p].word;
        last_word_cycle = cycle;
        break;
      end
    if (sideband_out[word_node][word_port].valid) begin
      port_words.push_back(sideband_out[word_node][word_port].word);
      port_word_cycles.push_back(cycle);
    end
  endfunction

  function automatic void watch_pin(int unsigned n, int unsigned p);
    watch_node.push_back(n);
    watch_port.push_back(p);
    watch_on = 1;
  endfunction

  // Head or tail of one packet sent on a watched pin
  function automatic bit sent_flit(int unsigned n, int unsigned p, int unsigned id, bit tail, output pin_flit_t entry);
    entry = '{default: '0};
    foreach (watched[i]) begin
      int unsigned flit_packet;
      int unsigned flit_index;
      if (watched[i].node != n || watched[i].port != p || !watched[i].up) continue;
      if (watched[i].flit.poison && !watched[i].flit.head) continue;
      flit_id(watched[i].flit, flit_packet, flit_index);
      if (flit_packet == id && (tail ? watched[i].flit.tail : watched[i].flit.head)) begin
        entry = watched[i];
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint sent_at(int unsigned n, int unsigned p, int unsigned id, bit tail);
    pin_flit_t entry;
    return sent_flit(n, p, id, tail, entry) ? entry.cycle : -1;
  endfunction

  // Outputs are final for the cycle just after the falling edge
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  // RECORD AND COUNTER CHECKS

  // Packet records of one router from the given log entry on, after its queue is read out
  task automatic packet_records_since(int unsigned n, int unsigned from, output record_entry_t found[$]);
    found.delete();
    apb_push(n, OpReadCount, RegRecordCount, '0);
    do wait_cycles(1); while (apb_ops[n].size() != 0);
    for (int i = from; i < record_log.size(); i++)
      if (record_log[i].node == n && record_log[i].high[28:26] != RecordEpochChange) found.push_back(record_log[i]);
  endtask

  task automatic read_errors(int unsigned n, output logic [31:0] counts[$]);
    int unsigned nodes[$];
    logic [31:0] values[$];
    counts.delete();
    nodes.push_back(n);
    for (int p = 0; p <= int'(NumNetPorts); p++) begin
      read_registers(nodes, RegErrors + 12'(4 * p), values);
      counts.push_back(values[0]);
    end
  endtask

  function automatic string record_text(record_entry_t entry);
    return $sformatf("kind %0d port %0d vc %0d src %s dst %s tag %h", entry.high[28:26], entry.high[25:22],
                     entry.high[21:20], coords_str(entry.low[31:16], NumDims), coords_str(entry.low[15:0], NumDims),
                     entry.high[15:0]);
  endfunction

  function automatic bit record_is(record_entry_t entry, sr_record_kind_e kind, int unsigned port,
                                   logic [1:0] vc, int unsigned id);
    return entry.high[28:26] == kind && entry.high[25:22] == port && entry.high[21:20] == vc &&
           entry.low[31:16] == node_coords(env.packets[id].src) && entry.low[15:0] == node_coords(env.packets[id].dst) &&
           entry.high[15:0] == env.packets[id].tag;
  endfunction

  int unsigned case_errors = 0;

  function automatic void case_error(string text);
    case_errors++;
    $display("CASE ERROR cycle %0d %s", cycle, text);
  endfunction

  // ERRORS of one router rose by one on the listed ports and not at all elsewhere
  function automatic void errors_rose(string name, int unsigned n, logic [31:0] counts_start[$], logic [31:0] counts_end[$],
                                      int unsigned ports[$]);
    for (int p = 0; p <= int'(NumNetPorts); p++) begin
      logic [31:0] expected;
      expected = counts_start[p];
      foreach (ports[i]) if (ports[i] == p) expected++;
      if (counts_end[p] != expected)
        case_error($sformatf("%s: router %s ERRORS[%0d] read %0d, expected %0d (%0d before the case)", name,
                             env.node_str(n), p, counts_end[p], expected, counts_start[p]));
      else sr_tb_log::checks++;
    end
  endfunction

  // CUT RECORDS

  // A worm leaves an idle router for its x+ neighbor, and the link falls
  // at the sender the given number of cycles after the head was sent
  task automatic cut_once_case(int unsigned n, int unsigned flits, int unsigned fall, bit msg_class);
    int unsigned   far;
    int unsigned   id;
    int unsigned   from;
    int unsigned   ports[$];
    string         name;
    longint        start;
    longint        took;
    logic [31:0]   counts_start[$];
    logic [31:0]   counts_end[$];
    record_entry_t found[$];
    pin_flit_t     head;
    far = neighbor_of(n, 0);
    name = $sformatf("%0d-flit worm, x+ down from h+%0d", flits, fall);
    wait_indication_low(8000);
    read_errors(n, counts_start);
    from = record_log.size();
    watched.delete();
    id = env.add_packet(n, far, msg_class, flits, 1'b0);
    arm_cut(n, 0, id, 0, fall, 2);
    start = cycle;
    while (cut_armed[n][0]) begin
      if (cycle - start > 2000) sr_tb_log::fail($sformatf("%s: head of packet %0d never sent", name, id));
      wait_cycles(1);
    end
    wait_cycles(fall + 4);
    `SR_CHECK(sent_flit(n, 0, id, 0, head), $sformatf("%s: head of packet %0d not seen on the pins", name, id));
    $display("%s: packet %0d head sent in cycle %0d on VC %0d", name, id, head.cycle, head.flit.vc);
    foreach (watched[i])
      if (watched[i].cycle <= head.cycle + 6)
        $display("  cycle h+%0d: head %0d tail %0d poison %0d vc %0d link up %0d", watched[i].cycle - head.cycle,
                 watched[i].flit.head, watched[i].flit.tail, watched[i].flit.poison, watched[i].flit.vc, watched[i].up);

    wait_epoch(20000, took);
    link_up_again(n, 0, cycle + 5, 3);
    wait_cycles(20);
    wait_epoch(20000, took);

    packet_records_since(n, from, found);
    read_errors(n, counts_end);
    foreach (found[i]) $display("%s: router %s record %s", name, env.node_str(n), record_text(found[i]));
    if (found.size() != 1 || !record_is(found[0], RecordCut, 1, head.flit.vc, id))
      case_error($sformatf("%s: router %s has %0d packet records for packet %0d, expected one cut record (kind 1 port 1 vc %0d)",
                           name, env.node_str(n), found.size(), id, head.flit.vc));
    else sr_tb_log::checks++;
    ports.push_back(1);
    errors_rose(name, n, counts_start, counts_end, ports);
  endtask

  // A worm cut at the sender gets exactly one cut record, also when its tail
  // is read in the cycle its VC sees the port down
  task automatic test_cut_record_once(string name);
    int unsigned n;
    int unsigned ends[$];
    n = interior_node();
    fault_start();
    watch_pin(n, 0);
    cut_once_case(n, 4, 1, 1'b0);
    cut_once_case(n, 5, 2, 1'b1);
    ends.push_back(n);
    ends.push_back(neighbor_of(n, 0));
    fault_finish(name, ends);
    `SR_CHECK(case_errors == 0, $sformatf("%0d cut record or counter errors, see CASE ERROR lines", case_errors));
  endtask

  // A worm crosses an interior router from x- to x+. Its source stops after
  // three flits, the x- link falls once the head and two body flits are sent
  // on x+, and the x+ link falls the given number of cycles after the head
  task automatic cut_poisoned_case(int unsigned fall, bit msg_class);
    int unsigned   n;
    int unsigned   up;
    int unsigned   far;
    int unsigned   dst;
    int unsigned   id;
    int unsigned   from;
    int unsigned   ports[$];
    string         name;
    longint        start;
    longint        took;
    logic [31:0]   counts_start[$];
    logic [31:0]   counts_end[$];
    record_entry_t found[$];
    pin_flit_t     head;
    pin_flit_t     arrival;
    int unsigned   cuts;
    int unsigned   truncations;
    n = interior_node();
    up = neighbor_of(n, 1);
    far = neighbor_of(n, 0);
    dst = (Radix > 3) ? neighbor_of(far, 0) : neighbor_of(far, 2);
    name = $sformatf("17-flit worm from x-, x- down from h+3, x+ down from h+%0d", fall);
    wait_indication_low(8000);
    read_errors(n, counts_start);
    from = record_log.size();
    watched.delete();
    env.pause_slot = up * 2 + msg_class;
    env.pause_index = 3;
    env.pause_until = cycle + 100_000;
    id = env.add_packet(up, dst, msg_class, MaxFlits, 1'b0);

    start = cycle;
    while (!sent_flit(n, 0, id, 0, head)) begin
      if (cycle - start > 2000) sr_tb_log::fail($sformatf("%s: head of packet %0d never sent", name, id));
      next_cycle();
    end
    schedule_link(n, 1, head.cycle + 3, 1'b0);
    schedule_link(up, 0, head.cycle + 5, 1'b0);
    schedule_link(n, 0, head.cycle + fall, 1'b0);
    schedule_link(far, 1, head.cycle + fall + 2, 1'b0);
    while (cycle < head.cycle + 8) next_cycle();
    `SR_CHECK(sent_flit(up, 0, id, 0, arrival), $sformatf("%s: head of packet %0d not seen leaving its source", name, id));
    $display("%s: packet %0d head sent in cycle h = %0d on VC %0d, arrived on VC %0d", name, id, head.cycle,
             head.flit.vc, arrival.flit.vc);
    foreach (watched[i])
      if (watched[i].node == n && watched[i].cycle <= head.cycle + 7)
        $display("  cycle h+%0d: head %0d tail %0d poison %0d vc %0d link up %0d", watched[i].cycle - head.cycle,
                 watched[i].flit.head, watched[i].flit.tail, watched[i].flit.poison, watched[i].flit.vc, watched[i].up);

    // The case needs exactly the head and two body flits sent by the source
    // and by the router, in h to h+2 at the router, so the poisoned tail
    // follows them and is caught unsent
    begin
      int unsigned from_source;
      int unsigned from_router;
      from_source = 0;
      from_router = 0;
      foreach (watched[i]) begin
        int unsigned flit_packet;
        int unsigned flit_index;
        if (!watched[i].up) continue;
        flit_id(watched[i].flit, flit_packet, flit_index);
        if (watched[i].flit.poison && !watched[i].flit.head) flit_packet = id;
        if (flit_packet != id) continue;
        if (watched[i].node == up) from_source++;
        if (watched[i].node == n) begin
          from_router++;
          if (watched[i].cycle > head.cycle + 2)
            case_error($sformatf("%s: flit sent on x+ in h+%0d, the case was not built", name, watched[i].cycle - head.cycle));
        end
      end
      if (from_source != 3 || from_router != 3)
        case_error($sformatf("%s: %0d flits sent by the source and %0d on x+, expected 3 each, the case was not built",
                             name, from_source, from_router));
    end

    env.pause_until = cycle + 20;
    wait_epoch(20000, took);
    link_up_again(up, 0, cycle + 5, 3);
    link_up_again(n, 0, cycle + 5, 3);
    wait_cycles(20);
    wait_epoch(20000, took);
    env.pause_slot = -1;

    packet_records_since(n, from, found);
    read_errors(n, counts_end);
    cuts = 0;
    truncations = 0;
    foreach (found[i]) begin
      $display("%s: router %s record %s", name, env.node_str(n), record_text(found[i]));
      if (record_is(found[i], RecordCut, 1, head.flit.vc, id)) cuts++;
      if (record_is(found[i], RecordTruncation, 2, arrival.flit.vc, id)) truncations++;
    end
    if (found.size() != 2 || cuts != 1 || truncations != 1)
      case_error($sformatf("%s: router %s has %0d packet records for packet %0d, %0d of them cut (kind 1 port 1 vc %0d) and %0d truncation (kind 3 port 2 vc %0d), expected exactly one of each",
                           name, env.node_str(n), found.size(), id, cuts, head.flit.vc, truncations, arrival.flit.vc));
    else sr_tb_log::checks++;
    ports.push_back(1);
    ports.push_back(2);
    errors_rose(name, n, counts_start, counts_end, ports);
  endtask

  // A poisoned tail caught unsent on a failed x+ link ends a cut packet like
  // any other tail, so the worm gets its truncation and its cut record
  task automatic test_cut_record_poisoned(string name);
    int unsigned n;
    int unsigned ends[$];
    n = interior_node();
    fault_start();
    watch_pin(n, 0);
    watch_pin(neighbor_of(n, 1), 0);
    cut_poisoned_case(5, 1'b0);
    cut_poisoned_case(3, 1'b1);
    cut_poisoned_case(4, 1'b0);
    ends.push_back(n);
    fault_finish(name, ends);
    `SR_CHECK(case_errors == 0, $sformatf("%0d cut record or counter errors, see CASE ERROR lines", case_errors));
  endtask

  // REMOVAL WITH A FALLEN FIRST CANDIDATE

  localparam int FillLead = 4;                // rounds before stable labels at which the fills start
  int unsigned fallback_reached = 0;          // episodes with a head caught as the case needs
  int unsigned fallback_late = 0;             // heads sent toward the removed node after the run
  int unsigned fallback_toward = 0;           // toward set again after it was clear

  // REMOVAL at the removed node is read every 16 cycles, so its completion is seen
  function automatic void removal_poll(int unsigned removed, ref int unsigned mark);
    if (removal_seen >= 0) return;
    if (reads_done[removed] != mark && apb_value[removed][1]) begin
      removal_seen = cycle;
      $display("router %s: REMOVAL bit 1 read set at cycle %0d", env.node_str(removed), cycle);
      return;
    end
    if (cycle % 16 == 0 && apb_ops[removed].size() == 0) begin
      mark = reads_done[removed];
      apb_push(removed, OpRead, RegRemoval, '0);
    end
  endfunction

  // One removal of the y+ neighbor with x+ falling offset cycles after the run
  task automatic fallback_episode(int unsigned episode, int offset, int unsigned router, int unsigned removed,
                                  int unsigned sources[$], int unsigned targets[$], int below,
                                  int unsigned holder_src, int unsigned holder_dst, int unsigned fill_dst);
    sr_epoch_t   active;
    sr_epoch_t   removal_epoch;
    longint      start;
    longint      drain_start;
    longint      run_word;
    longint      run_irq;
    longint      run;
    longint      drop;
    longint      fill_sent;
    longint      clear_at;
    longint      toward_clear;
    longint      took;
    int unsigned mark;
    int unsigned fills[2];
    int          victims[2];
    int          holders[2];
    int unsigned source_of[2];
    int unsigned waiting;
    int unsigned caught;
    int unsigned diameter;

    diameter = env.mesh.diameter;
    wait_cycles(400);
    watched.delete();
    port_words.delete();
    port_word_cycles.delete();
    for (int c = 0; c < 2; c++) begin
      source_of[c] = sources[(episode + c) % sources.size()];
      victims[c] = -1;
      holders[c] = -1;
    end
    active = run_epoch[router];
    removal_epoch = active + 1;
    mark = reads_done[removed];
    removal_node = removed;
    removal_seen = -1;
    env.node_removing(removed);
    env.set_node_removed(removed, 1'b1);
    apb_push(removed, OpWrite, RegRemoval, 32'h1);
    start = cycle;
    $display("episode %0d: removal of router %s commanded at cycle %0d, router %s runs epoch %0d", episode,
             env.node_str(removed), cycle, env.node_str(router), active);

    // Fills start a few rounds before the router's labels of the removal epoch are stable
    while (!(last_word_cycle > start && last_word.epoch == removal_epoch &&
             int'(last_word.stability) + FillLead >= int'(diameter))) begin
      if (cycle - start > 4000) sr_tb_log::fail($sformatf("episode %0d: router %s never labels epoch %0d", episode,
                                                          env.node_str(router), removal_epoch));
      removal_poll(removed, mark);
      next_cycle();
    end

    // 17 flits on VC0 of class 0 and then 8 on VC0 of class 1 leave neither VC
    // a credit under the share limit, so the next head on either waits
    fills[0] = env.add_packet(router, fill_dst, 1'b0, MaxFlits, 1'b0);
    while (sent_at(router, 0, fills[0], 1) < 0) begin
      if (cycle - start > 6000) sr_tb_log::fail($sformatf("episode %0d: first fill never sent", episode));
      removal_poll(removed, mark);
      next_cycle();
    end
    fill_sent = sent_at(router, 0, fills[0], 0);
    fills[1] = env.add_packet(router, fill_dst, 1'b1, 8, 1'b0);
    while (sent_at(router, 0, fills[1], 0) < 0) begin
      if (cycle - start > 6000) sr_tb_log::fail($sformatf("episode %0d: second fill never sent", episode));
      removal_poll(removed, mark);
      next_cycle();
    end
    for (int c = 0; c < 2; c++) begin
      if (source_of[c] == router) continue;
      if (int'(source_of[c]) == below) holders[c] = env.add_packet(holder_src, holder_dst, c[0], MaxFlits, 1'b0);
      else victims[c] = env.add_packet(source_of[c], targets[(episode + c) % targets.size()], c[0], 4, 1'b0);
    end
    while (sent_at(router, 0, fills[1], 1) < 0) begin
      if (cycle - start > 6000) sr_tb_log::fail($sformatf("episode %0d: second fill never ended", episode));
      removal_poll(removed, mark);
      next_cycle();
    end
    for (int c = 0; c < 2; c++)
      if (source_of[c] == router)
        victims[c] = env.add_packet(router, targets[(episode + c) % targets.size()], c[0], 4, 1'b0);

    // The y- victim leaves its source while the holder keeps that source's x+ VC
    for (int c = 0; c < 2; c++) begin
      if (holders[c] < 0) continue;
      while (sent_at(below, 0, holders[c], 0) < 0) begin
        if (cycle - start > 6000) sr_tb_log::fail($sformatf("episode %0d: holder never sent", episode));
        removal_poll(removed, mark);
        next_cycle();
      end
      victims[c] = env.add_packet(below, targets[(episode + c) % targets.size()], c[0], 4, 1'b0);
    end

    // The run, from the first word of the removal epoch with settled set
    while (!(last_word_cycle > start && last_word.epoch == removal_epoch && last_word.settled >= 1)) begin
      if (cycle - start > 8000) sr_tb_log::fail($sformatf("episode %0d: router %s never runs epoch %0d", episode,
                                                          env.node_str(router), removal_epoch));
      removal_poll(removed, mark);
      next_cycle();
    end
    run_word = last_word_cycle - 2;
    drop = run_word + offset;
    $display("episode %0d: router %s runs epoch %0d in cycle %0d by its words, first fill sent in %0d", episode,
             env.node_str(router), removal_epoch, run_word, fill_sent);
    link_down(router, 0, drop, 2);
    while (cycle < drop) begin
      removal_poll(removed, mark);
      next_cycle();
    end

    // A head still at the router with an old route was allocated before the
    // run, and on x+ because y+ is idle
    drain_start = -1;
    foreach (port_words[i])
      if (drain_start < 0 && port_words[i].epoch == removal_epoch && int'(port_words[i].stability) >= int'(diameter))
        drain_start = port_word_cycles[i];
    waiting = 0;
    caught = 0;
    for (int c = 0; c < 2; c++) begin
      int unsigned id;
      bit          old_route;
      if (victims[c] < 0) continue;
      id = victims[c];
      if (env.packets[id].state != PacketInNetwork || env.packets[id].at_node != router) continue;
      waiting++;
      if (source_of[c] == router)
        old_route = drain_start < 0 || env.packets[id].injected < drain_start - 1;
      else
        old_route = env.packets[id].epoch != removal_epoch && env.packets[id].route.cand_valid == 2'b11 &&
                    env.packets[id].route.cand_port[1] == sr_port_t'(3);
      if (old_route) caught++;
      if (source_of[c] == router)
        $display("episode %0d: packet %0d class %0d waits at %s at the drop, taken in cycle %0d, labels stable from %0d, %s",
                 episode, id, c, env.node_str(router), env.packets[id].injected, drain_start,
                 old_route ? "old route" : "new route");
      else
        $display("episode %0d: packet %0d class %0d from %s waits at %s at the drop, route %s epoch %0d, %s", episode,
                 id, c, env.node_str(env.packets[id].src), env.node_str(router), route_str(env.packets[id].route),
                 env.packets[id].epoch, old_route ? "old route" : "new route");
    end
    if (caught != 0) fallback_reached++;
    while (run_epoch[router] != removal_epoch && cycle < drop + 100) begin
      removal_poll(removed, mark);
      next_cycle();
    end
    run_irq = (run_epoch[router] == removal_epoch) ? run_cycle[router] : -1;

    // Completion at the removed node, watched for 300 cycles, then the link
    // comes back and the command is cleared
    while (removal_seen < 0) begin
      if (cycle - start > 12000) sr_tb_log::fail($sformatf("episode %0d: REMOVAL bit 1 not set", episode));
      removal_poll(removed, mark);
      next_cycle();
    end
    wait_cycles(300);
    link_up_again(router, 0, cycle + 1, 3);
    wait_epoch(20000, took);
    clear_at = cycle;
    removal_node = -1;
    removal_seen = -1;
    apb_push(removed, OpWrite, RegRemoval, '0);
    env.set_node_removed(removed, 1'b0);
    env.node_removed[removed] = 0;
    wait_cycles(20);
    wait_epoch(20000, took);

    $display("episode %0d: run in cycle %0d by the agent, %0d by the words, labels stable from %0d, fill sent in %0d, x+ down in %0d (run + %0d), %0d of 2 victims waiting, %0d with an old route",
             episode, run_irq, run_word, drain_start, fill_sent, drop, offset, waiting, caught);

    // No head toward the removed node from two cycles after the run, the
    // earliest a head allocated in the cycle of the run is on the pins. The
    // run is taken from the words, whose settled count is set at the
    // earliest in the word built in the cycle after the run, so it is never
    // early. The agent's run cycle is shown beside it.
    run = run_word;
    foreach (watched[i])
      if (watched[i].node == router && watched[i].port == 2 && watched[i].up && watched[i].flit.head &&
          watched[i].cycle < clear_at) begin
        int unsigned id;
        int unsigned index;
        flit_id(watched[i].flit, id, index);
        if (watched[i].cycle >= run + 2) begin
          fallback_late++;
          $display("LATE HEAD episode %0d: packet %0d left %s on y+ toward the removed node in cycle %0d = run + %0d, x+ down at run + %0d",
                   episode, id, env.node_str(router), watched[i].cycle, watched[i].cycle - run, drop - run);
        end else begin
          $display("episode %0d: packet %0d left on y+ in cycle %0d = run %0d", episode, id, watched[i].cycle,
                   watched[i].cycle - run);
        end
      end

    // toward falls at most once after the run
    toward_clear = -1;
    foreach (port_words[i]) begin
      if (port_word_cycles[i] >= clear_at) break;
      if (toward_clear < 0 && port_words[i].epoch == removal_epoch && port_words[i].settled >= 1 && !port_words[i].toward)
        toward_clear = port_word_cycles[i];
      else if (toward_clear >= 0 && port_words[i].toward) begin
        fallback_toward++;
        $display("TOWARD episode %0d: word of %s on y+ in cycle %0d sets toward, clear after the run since cycle %0d",
                 episode, env.node_str(router), port_word_cycles[i], toward_clear);
        break;
      end
    end
  endtask

  // Heads at the router for nodes ahead in x+ and y+ are allocated on x+,
  // whose neighbor keeps every flit 150 to 300 cycles, when the y+ neighbor
  // is removed. The x+ link then falls 5 to 40 cycles after the router runs
  // the removal epoch. No output VC toward the removed node may be allocated
  // from the run on, so those heads must not fall back to y+.
  task automatic test_removal_fallback(string name);
    int unsigned router;
    int unsigned removed;
    int unsigned upstream;
    int          below;
    int unsigned holder_src;
    int unsigned holder_dst;
    int unsigned fill_dst;
    int unsigned sources[$];
    int unsigned targets[$];
    int unsigned ends[$];
    int          offsets[$];
    int          link;

    // On the 3x3x3x3 mesh the guard refuses y+ from (1,1,1,1) for every
    // node ahead in x and y, so the router sits in row y = 0 there
    if (NumDims == 4) begin
      router = node_at(1, 0, 1, 1);
      below = -1;
      targets = '{node_at(2, 1, 1, 1), node_at(2, 2, 1, 1)};
      fill_dst = node_at(2, 2, 1, 1);
      holder_src = 0;
      holder_dst = 0;
    end else begin
      router = node_at(1, 1, 1, 0);
      below = node_at(1, 0, 1, 0);
      targets = '{node_at(2, 2, 1, 0), node_at(3, 2, 1, 0), node_at(2, 3, 1, 0), node_at(3, 3, 1, 0)};
      fill_dst = node_at(3, 3, 1, 0);
      holder_src = node_at(0, 0, 1, 0);
      holder_dst = node_at(3, 0, 1, 0);
    end
    removed = neighbor_of(router, 2);
    upstream = neighbor_of(router, 1);
    sources.push_back(router);
    sources.push_back(upstream);
    if (below >= 0) sources.push_back(below);

    // Every victim and fill is offered x+ and then y+ at the router
    foreach (targets[i]) begin
      sr_route_t route;
      route = env.mesh.route_at(node_coords(router), PortLocal, 1'b0, 1'b1, node_coords(targets[i]), 2'd0, NetInc,
                                1'b0, 1'b0);
      `SR_CHECK(route.cand_valid == 2'b11 && route.cand_port[0] == sr_port_t'(1) && route.cand_port[1] == sr_port_t'(3),
                $sformatf("route at %s for %s is %s, not x+ then y+", env.node_str(router), env.node_str(targets[i]),
                          route_str(route)));
    end

    fault_start();
    link = sr_tb_hold::find($sformatf("tb_mesh.g_node[%0d].g_dim[0].g_link.u_link", router));
    `SR_CHECK(link >= 0, $sformatf("no link partner enrolled for the x+ link of the router, names look like %s",
                                   sr_tb_hold::names.size() != 0 ? sr_tb_hold::names[0] : "nothing"));
    sr_tb_hold::link = link;
    sr_tb_hold::to_a = 1;
    sr_tb_hold::min_cycles = 150;
    sr_tb_hold::max_cycles = 300;
    watch_pin(router, 0);
    watch_pin(router, 2);
    if (below >= 0) watch_pin(below, 0);
    word_node = router;
    word_port = 2;

    offsets = '{5, 12, 20, 30, 40};
    foreach (offsets[e])
      fallback_episode(e, offsets[e], router, removed, sources, targets, below, holder_src, holder_dst, fill_dst);

    ends.push_back(router);
    ends.push_back(removed);
    fault_finish(name, ends);
    sr_tb_log::measure({name, "_late_heads"}, real'(fallback_late), "heads", "0");
    sr_tb_log::measure({name, "_episodes_built"}, real'(fallback_reached), "episodes", "at least 1");
    `SR_CHECK(fallback_reached > 0, "no episode had a head with an old route allocated on x+ when x+ fell, so the case was not built");
    `SR_CHECK(fallback_late == 0,
              $sformatf("%0d heads left toward the removed node two or more cycles after the run, see LATE HEAD lines",
                        fallback_late));
    `SR_CHECK(fallback_toward == 0,
              $sformatf("%0d episodes set toward again after it was clear, see TOWARD lines", fallback_toward));
    `SR_CHECK(removal_late_in == 0 && removal_late_out == 0 && removal_late_eject == 0,
              $sformatf("%0d flits reached, %0d left and %0d were ejected at the removed router after completion",
                        removal_late_in, removal_late_out, removal_late_eject));
  endtask

  // LINK FLAP BURSTS AND FAR EPOCHS

  localparam logic [11:0] RegLabel = 12'h014;

  function automatic string epoch_str(logic [31:0] value);
    string phases[4] = '{"idle", "labeling", "draining", "bad"};
    return $sformatf("phase %s, active %0d, target %0d, route %0d", phases[value[13:12]], value[3:0], value[7:4],
                     value[11:8]);
  endfunction

  // EPOCH of every router read now, and a failure naming the first one
  // that is not idle on the newest epoch
  task automatic epoch_hang(string name, longint from);
    int unsigned all_nodes[$];
    logic [31:0] values[$];
    string       first;
    int unsigned behind;
    for (int n = 0; n < node_count; n++) all_nodes.push_back(n);
    read_registers(all_nodes, RegEpoch, values);
    first = "";
    behind = 0;

    // Draining routers first, they hold the others back
    for (int pass = 0; pass < 2; pass++)
      foreach (values[n])
        if (!env.node_dead[n] && (values[n][13:12] == 2'd2) == (pass == 0) &&
            (values[n][13:12] != 2'd0 || values[n][3:0] != env.newest_epoch)) begin
          if (behind++ < 8)
            $display("router %s: EPOCH %s, words of epoch %0d", env.node_str(n), epoch_str(values[n]),
                     env.advertised[n]);
          if (first == "") first = $sformatf("router %s in %s", env.node_str(n), epoch_str(values[n]));
        end
    sr_tb_log::fail($sformatf("[epoch_hang] %s: %s at cycle %0d, %0d cycles after the last link change, newest epoch %0d, %0d routers behind",
                              name, first, cycle, cycle - from, env.newest_epoch, behind));
  endtask

  // Every live router runs the newest epoch within bound cycles of from, and
  // no newer one starts for 200 cycles
  task automatic wait_epoch_bound(string name, longint from, longint bound, output longint took);
    longint since;
    longint last_run;
    since = -1;
    forever begin
      if (all_running(env.newest_epoch)) begin
        if (since < 0) since = cycle;
        if (cycle - since >= 200) break;
      end else begin
        since = -1;
      end
      if (cycle - from > bound + 400) epoch_hang(name, from);
      wait_cycles(1);
    end
    last_run = 0;
    for (int n = 0; n < node_count; n++)
      if (!env.node_dead[n] && run_cycle[n] > last_run) last_run = run_cycle[n];
    took = last_run - from;
    $display("%s: every live router runs epoch %0d, %0d cycles after the last link change", name, env.newest_epoch,
             took);
    sr_tb_log::measure({name, "_epoch_cycles"}, real'(took), "cycles", $sformatf("%0d", bound));
    `SR_CHECK(took <= bound, $sformatf("%s: new epoch everywhere %0d cycles after the last link change, target %0d", name,
                                       took, bound));
  endtask

  // Every router idle on the newest epoch with the labels of the PN fixpoint
  // of the fault map
  task automatic epoch_labels_check(string name);
    int unsigned all_nodes[$];
    logic [31:0] epochs[$];
    logic [31:0] labels[$];
    sr_ref_mesh  fixpoint;
    int unsigned wrong;
    for (int n = 0; n < node_count; n++) all_nodes.push_back(n);
    read_registers(all_nodes, RegEpoch, epochs);
    read_registers(all_nodes, RegLabel, labels);
    fixpoint = env.snapshot();
    wrong = 0;
    foreach (epochs[n]) begin
      logic [31:0] expected;
      if (env.node_dead[n]) continue;
      expected = '0;
      for (int s = 0; s < int'(ref_num_subnets(NumDims)); s++)
        expected[2*s+:2] = fixpoint.label(env.coords[n], s);
      if (epochs[n][13:12] != 2'd0 || epochs[n][3:0] != env.newest_epoch || epochs[n][7:4] != env.newest_epoch ||
          labels[n] != expected) begin
        if (wrong++ < 8)
          $display("router %s: EPOCH %s, LABEL %h, expected idle on epoch %0d with LABEL %h", env.node_str(n),
                   epoch_str(epochs[n]), labels[n], env.newest_epoch, expected);
      end
    end
    `SR_CHECK(wrong == 0, $sformatf("%s: %0d routers not idle on epoch %0d with the labels of the PN fixpoint", name,
                                    wrong, env.newest_epoch));
  endtask

  // Three or four links of one interior router fall within a few cycles of
  // each other and rise 20 to 300 cycles later, four times, under 50 to 100%
  // offered load. Which end falls and rises first, the skews and the gaps
  // come from the seed.
  task automatic test_link_flap_burst(string name);
    int unsigned router;
    int unsigned ends[$];
    longint      start;
    longint      last_change;
    longint      took;
    real         load;
    router = interior_node();
    load = real'($urandom_range(100, 50)) / 100.0;
    fault_start();
    set_traffic(load, 1, MaxFlits, 20);
    $display("%s: offered load %0.2f at router %s and around it", name, load, env.node_str(router));
    wait_cycles(1000);

    start = cycle + 2;
    last_change = start;
    for (int burst = 0; burst < 4; burst++) begin
      int unsigned ports[$];
      int unsigned count;
      for (int p = 0; p < int'(NumNetPorts); p++) ports.push_back(p);
      ports.shuffle();
      count = $urandom_range(4, 3);
      for (int i = 0; i < int'(count); i++) begin
        int unsigned p;
        int unsigned far;
        longint      down_at;
        longint      up_at;
        p = ports[i];
        far = neighbor_of(router, p);
        down_at = start + $urandom_range(4);
        up_at = down_at + $urandom_range(300, 20);
        if ($urandom_range(1)) link_down(router, p, down_at, $urandom_range(Cfg.LinkSkew));
        else link_down(far, p ^ 1, down_at, $urandom_range(Cfg.LinkSkew));
        if ($urandom_range(1)) link_up_again(router, p, up_at, $urandom_range(Cfg.LinkSkew));
        else link_up_again(far, p ^ 1, up_at, $urandom_range(Cfg.LinkSkew));
        if (up_at + Cfg.LinkSkew > last_change) last_change = up_at + Cfg.LinkSkew;
        if (burst == 0) ends.push_back(far);
      end
      start = last_change + $urandom_range(300, 10);
    end
    while (cycle <= last_change) wait_cycles(1);
    wait_epoch_bound(name, last_change, 3000, took);
    epoch_labels_check(name);
    wait_cycles(1000);
    ends.push_back(router);
    fault_finish(name, ends);
  endtask

  // A router drains seven epochs ahead of its active one, held by a local
  // head behind a worm whose tail its source withholds. Its z+ link falls and
  // rises, so the neighbors move two epochs past its target, and two heads of
  // the neighbors' route epoch reach it on x- for z+. Once the worm's tail
  // comes, the router must run its target and join its neighbors.
  task automatic test_far_epoch_drain(string name);
    int unsigned router;
    int unsigned upstream;
    int unsigned west;
    int unsigned above;
    int unsigned dst;
    int unsigned slot;
    int unsigned worm;
    int unsigned local_head;
    int unsigned first;
    int unsigned second;
    int unsigned none[$];
    logic [31:0] override_value;
    logic [31:0] values[$];
    int unsigned nodes[$];
    sr_epoch_t   active;
    longint      last_run;
    longint      down_at;
    longint      up_at;
    longint      start;
    longint      took;
    router = node_at(1, 1, 1, 1);
    upstream = node_at(1, 2, 1, 1);
    west = node_at(0, 1, 1, 1);
    above = node_at(1, 1, 2, 1);
    dst = node_at(Radix - 1, 1, 1, 1);
    slot = upstream * 2;
    nodes.push_back(router);
    fault_start();

    // Nothing moves on purpose while the router drains, so the stall watchdog waits longer
    env.stall_limit = 40000;

    // A dead x+ link at the upstream router leaves the worm the y- hop
    link_down(upstream, 0, cycle + 1, 2);
    wait_cycles(2);
    wait_epoch(5000, last_run);

    // The worm enters on y+ with x+ its only candidate, its source stops after four flits
    worm = env.add_packet(upstream, dst, 0, MaxFlits, 0);
    start = cycle;
    while (env.inject_index[slot] < 4 || env.inject_id[slot] != int'(worm)) begin
      if (cycle - start > 2000) sr_tb_log::fail($sformatf("%s: worm %0d not injected", name, worm));
      wait_cycles(1);
    end
    env.inject_hold[slot] = 1;
    wait_cycles(100);
    `SR_CHECK(env.packets[worm].hops >= 2 && env.sent_open[router * MaxNetPorts][1] == int'(worm),
              $sformatf("%s: worm %0d does not hold the x+ output VC of router %s (head at %s after %0d hops)", name,
                        worm, env.node_str(router), env.node_str(env.packets[worm].at_node), env.packets[worm].hops));

    // A local head waits for the same output VC
    local_head = env.add_packet(router, dst, 0, 2, 0);
    wait_cycles(100);
    `SR_CHECK(env.packets[local_head].state == PacketInNetwork && env.packets[local_head].at_node == router,
              $sformatf("%s: packet %0d not waiting at router %s", name, local_head, env.node_str(router)));

    // Six OVERRIDE writes, each after the neighbors ran the epoch before
    active = run_epoch[router];
    override_value = '0;
    for (int step = 1; step <= 6; step++) begin
      override_value[3] = ~override_value[3];
      apb_push(router, OpWrite, RegOverride, override_value);
      wait_others(router, active + sr_epoch_t'(step), 6000);
      `SR_CHECK(run_epoch[router] == active,
                $sformatf("%s: router %s runs epoch %0d during the writes", name, env.node_str(router),
                          run_epoch[router]));
    end
    read_registers(nodes, RegEpoch, values);
    $display("%s: router %s EPOCH %s after six writes", name, env.node_str(router), epoch_str(values[0]));

    // The seventh write, then z+ falls at both ends and rises. Both heads
    // leave the x- neighbor before the word without z+ reaches it.
    override_value[3] = ~override_value[3];
    apb_push(router, OpWrite, RegOverride, override_value);
    wait_cycles(20);
    first = env.add_packet(west, above, 0, 2, 0);
    second = env.add_packet(west, above, 0, 2, 0);
    down_at = cycle + 3;
    up_at = down_at + 30;
    link_down(router, 4, down_at, 0);
    link_up_again(router, 4, up_at, 0);
    wait_cycles(400);
    read_registers(nodes, RegEpoch, values);
    $display("%s: router %s EPOCH %s, packets %0d and %0d at %s after %0d and %0d hops, epochs %0d and %0d", name,
             env.node_str(router), epoch_str(values[0]), first, second, env.node_str(env.packets[first].at_node),
             env.packets[first].hops, env.packets[second].hops, env.packets[first].epoch, env.packets[second].epoch);

    // The worm's tail, then the worm and the local head leave
    env.inject_hold[slot] = 0;
    wait_epoch_bound(name, up_at, 3000, took);
    wait_delivered(worm, 2000);
    wait_delivered(local_head, 2000);
    wait_delivered(first, 2000);
    wait_delivered(second, 2000);
    epoch_labels_check(name);
    fault_finish(name, nodes);
  endtask

  // Every router but one runs epoch for 200 cycles in a row
  task automatic wait_others(int unsigned skip, sr_epoch_t epoch, longint budget);
    longint start;
    longint since;
    start = cycle;
    since = -1;
    forever begin
      bit running;
      running = 1;
      for (int n = 0; n < node_count; n++)
        if (n != int'(skip) && !env.node_dead[n] && run_epoch[n] != epoch) running = 0;
      if (running) begin
        if (since < 0) since = cycle;
        if (cycle - since >= 200) break;
      end else begin
        since = -1;
      end
      if (cycle - start > budget)
        sr_tb_log::fail($sformatf("routers other than %s not running epoch %0d %0d cycles after it started",
                                  env.node_str(skip), epoch, budget));
      wait_cycles(1);
    end
  endtask

  // CASE STEPS AND WORD LOG

  typedef enum int {
    WordAny,
    WordStable,
    WordBehind,
    WordRemoval,
    WordSettled
  } word_kind_e;

  string  step_names [$];
  longint step_cycles[$];

  function automatic int step_add(string text);
    step_names.push_back(text);
    step_cycles.push_back(-1);
    return step_names.size() - 1;
  endfunction

  function automatic void step_reached(int index, longint at);
    if (step_cycles[index] < 0) step_cycles[index] = at;
  endfunction

  function automatic void steps_show(string name);
    foreach (step_names[i])
      if (step_cycles[i] >= 0) $display("%s: step %0d at cycle %0d: %s", name, i + 1, step_cycles[i], step_names[i]);
      else $display("%s: step %0d NOT REACHED: %s", name, i + 1, step_names[i]);
  endfunction

  // A case that was not built fails here, so the test cannot pass without it
  function automatic void steps_check(string name);
    int unsigned missing;
    string       first;
    missing = 0;
    first = "";
    foreach (step_names[i])
      if (step_cycles[i] < 0 && missing++ == 0) first = step_names[i];
    if (missing != 0) begin
      steps_show(name);
      sr_tb_log::fail($sformatf("[case_steps] %s: %0d of %0d steps of the case not reached, first: %s", name, missing,
                                step_names.size(), first));
    end
    $display("%s: all %0d steps of the case reached", name, step_names.size());
    sr_tb_log::checks++;
  endfunction

  function automatic void steps_fail(string name, string reason);
    steps_show(name);
    sr_tb_log::fail($sformatf("[case_steps] %s: %s", name, reason));
  endfunction

  function automatic void word_log_step();
    foreach (word_log_node[i])
      if (sideband_out[word_log_node[i]][word_log_port[i]].valid)
        word_log.push_back('{cycle, word_log_node[i], word_log_port[i],
                             sideband_out[word_log_node[i]][word_log_port[i]].word});
  endfunction

  function automatic void log_words(int unsigned n, int unsigned p);
    word_log_node.push_back(n);
    word_log_port.push_back(p);
    word_log_on = 1;
  endfunction

  // Last word router n sent on port (p + 1) up to the given cycle
  function automatic longint word_before(int unsigned n, int unsigned p, longint at, output sr_sb_word_t word);
    word = '0;
    for (int i = word_log.size() - 1; i >= 0; i--)
      if (word_log[i].node == n && word_log[i].port == p && word_log[i].cycle <= at) begin
        word = word_log[i].word;
        return word_log[i].cycle;
      end
    return -1;
  endfunction

  // First word of the epoch router n sent on port (p + 1) from the given cycle on
  function automatic longint first_word(int unsigned n, int unsigned p, longint from, sr_epoch_t epoch,
                                        word_kind_e kind, output sr_sb_word_t word);
    word = '0;
    foreach (word_log[i]) begin
      sr_sb_word_t seen;
      bit          match;
      seen = word_log[i].word;
      if (word_log[i].node != n || word_log[i].port != p || word_log[i].cycle < from || seen.epoch != epoch) continue;
      case (kind)
        WordStable:  match = int'(seen.stability) == int'(env.mesh.diameter);
        WordBehind:  match = seen.behind;
        WordRemoval: match = seen.removal;
        WordSettled: match = seen.settled >= 1;
        default:     match = 1;
      endcase
      if (match) begin
        word = seen;
        return word_log[i].cycle;
      end
    end
    return -1;
  endfunction

  // Nothing enters, leaves or is ejected at the removed router from the
  // cycle after its completion was seen
  function automatic void gone_watch();
    if (gone_seen < 0 && removed_irq[gone_node]) begin
      gone_seen = cycle;
      $display("router %s: REMOVED interrupt seen at cycle %0d", env.node_str(gone_node), cycle);
    end
    if (gone_seen < 0 && cycle % 16 == 0 && apb_ops[gone_node].size() == 0)
      apb_push(gone_node, OpReadRemoval, RegRemoval, '0);
    if (gone_seen < 0 || cycle <= gone_seen) return;
    for (int p = 0; p < int'(NumNetPorts); p++) begin
      int unsigned id;
      int unsigned index;
      if (flit_in[gone_node][p].valid && link_up[gone_node][p]) begin
        flit_id(flit_in[gone_node][p], id, index);
        sr_tb_log::fail($sformatf("[after_removal] router %s: flit %0d of packet %0d arrives on port %0d at cycle %0d, REMOVAL bit 1 seen set at cycle %0d",
                                  env.node_str(gone_node), index, id, p + 1, cycle, gone_seen));
      end
      if (flit_out[gone_node][p].valid && link_up[gone_node][p]) begin
        flit_id(flit_out[gone_node][p], id, index);
        sr_tb_log::fail($sformatf("[after_removal] router %s: flit %0d of packet %0d sent on port %0d at cycle %0d, REMOVAL bit 1 seen set at cycle %0d",
                                  env.node_str(gone_node), index, id, p + 1, cycle, gone_seen));
      end
    end
    for (int c = 0; c < 2; c++)
      if (eject_valid[gone_node][c])
        sr_tb_log::fail($sformatf("[after_removal] router %s: flit ejected on class %0d at cycle %0d, REMOVAL bit 1 seen set at cycle %0d",
                                  env.node_str(gone_node), c, cycle, gone_seen));
  endfunction

  // Changes of epoch, stability count and behind in the words of router n on
  // port (p + 1) between two cycles, one line per router
  function automatic void words_show(string name, int unsigned n, int unsigned p, longint from, longint to);
    string       text;
    sr_sb_word_t last;
    bit          any;
    text = "";
    any = 0;
    last = '0;
    foreach (word_log[i]) begin
      sr_sb_word_t seen;
      seen = word_log[i].word;
      if (word_log[i].node != n || word_log[i].port != p || word_log[i].cycle < from || word_log[i].cycle > to) continue;
      if (any && seen.epoch == last.epoch && seen.stability == last.stability && seen.behind == last.behind) continue;
      text = {text, $sformatf(" %0d:%0d/%0d%s", word_log[i].cycle, seen.epoch, seen.stability, seen.behind ? "b" : "")};
      last = seen;
      any = 1;
    end
    $display("%s: words of %s on port %0d (cycle:epoch/count) %s", name, env.node_str(n), p + 1, text);
  endfunction

  // Every listed router runs epoch for 200 cycles in a row. With a case name a miss means the
  // case was not built.
  task automatic wait_group(int unsigned nodes[$], sr_epoch_t epoch, longint budget, string what,
                            string case_name = "");
    longint start;
    longint since;
    start = cycle;
    since = -1;
    forever begin
      bit running;
      running = 1;
      foreach (nodes[i]) if (run_epoch[nodes[i]] != epoch) running = 0;
      if (running) begin
        if (since < 0) since = cycle;
        if (cycle - since >= 200) break;
      end else begin
        since = -1;
      end
      if (cycle - start > budget) begin
        int unsigned shown;
        shown = 0;
        foreach (nodes[i])
          if (run_epoch[nodes[i]] != epoch && shown++ < 8)
            $display("router %s runs epoch %0d, advertises %0d", env.node_str(nodes[i]), run_epoch[nodes[i]],
                     env.advertised[nodes[i]]);
        if (case_name != "")
          steps_fail(case_name, $sformatf("%s not running epoch %0d %0d cycles after cycle %0d", what, epoch, budget,
                                          start));
        else sr_tb_log::fail($sformatf("%s not running epoch %0d %0d cycles after cycle %0d", what, epoch, budget, start));
      end
      wait_cycles(1);
    end
  endtask

  // Every listed router idle on one epoch, its words showing it, for 300 cycles
  task automatic wait_group_settled(int unsigned nodes[$], longint budget, string what, output sr_epoch_t epoch);
    longint start;
    longint since;
    start = cycle;
    since = -1;
    forever begin
      bit settled;
      settled = 1;
      epoch = run_epoch[nodes[0]];
      foreach (nodes[i])
        if (run_epoch[nodes[i]] != epoch || env.advertised[nodes[i]] != epoch || !env.calm_now[nodes[i]]) settled = 0;
      if (settled) begin
        if (since < 0) since = cycle;
        if (cycle - since >= 300) break;
      end else begin
        since = -1;
      end
      if (cycle - start > budget) sr_tb_log::fail($sformatf("%s not settled on one epoch %0d cycles after cycle %0d", what,
                                                           budget, start));
      wait_cycles(1);
    end
  endtask

  // A worm from src holds its output VC at router, its source stopping after
  // four flits, and a local head at router waits for the same VC
  task automatic hold_drain(string name, int unsigned router, int unsigned src, int unsigned dst, int step,
                            output int unsigned worm, output int unsigned local_head);
    hold_drain_at(name, router, src, dst, 0, 1, step, worm, local_head);
  endtask

  // The same with the worm on VC vc of class 0 of port (p + 1)
  task automatic hold_drain_at(string name, int unsigned router, int unsigned src, int unsigned dst, int unsigned p,
                               int unsigned vc, int step, output int unsigned worm, output int unsigned local_head);
    int unsigned slot;
    longint      start;
    slot = src * 2;
    worm = env.add_packet(src, dst, 0, MaxFlits, 0);
    start = cycle;
    while (env.inject_index[slot] < 4 || env.inject_id[slot] != int'(worm)) begin
      if (cycle - start > 2000) steps_fail(name, $sformatf("worm %0d not injected", worm));
      wait_cycles(1);
    end
    env.inject_hold[slot] = 1;
    wait_cycles(100);
    local_head = env.add_packet(router, dst, 0, 2, 0);
    wait_cycles(100);
    $display("%s: worm %0d head at %s after %0d hops, port %0d VC %0d of %s held by packet %0d, packet %0d at %s", name,
             worm, env.node_str(env.packets[worm].at_node), env.packets[worm].hops, p + 1, vc, env.node_str(router),
             env.sent_open[router * MaxNetPorts + p][vc], local_head, env.node_str(env.packets[local_head].at_node));
    if (env.sent_open[router * MaxNetPorts + p][vc] == int'(worm) && env.packets[local_head].state == PacketInNetwork &&
        env.packets[local_head].at_node == router)
      step_reached(step, cycle);
    else steps_fail(name, $sformatf("the worm does not hold VC %0d of port %0d of %s with the local head waiting for it", vc,
                                    p + 1, env.node_str(router)));
  endtask

  // FAR NEIGHBOR EIGHT PAST A TARGET SEVEN AHEAD

  localparam int unsigned PortZPlus = 4;    // port index of z+, its port number less one
  localparam int unsigned PortZMinus = 5;

  function automatic bit epoch_fits(sr_epoch_t a);
    sr_epoch_t last;
    last = a + 4'd15;
    return last[3];
  endfunction

  // The mesh is cut between z = 1 and z = 2. Router R of the lower part is
  // held in draining seven epochs ahead of its active epoch A, and its z+
  // link then comes up to a router of the upper part that labels A + 15 with
  // its own target seven ahead of A + 8. Two heads for that router reach R
  // from x- with z+ their only candidate, routed from R's stable word of
  // A + 7 while R's x- neighbor still labels it. Once the worm's tail comes R
  // must run its target and the parts must agree on one epoch.
  task automatic test_seven_ahead_far(string name);
    int unsigned router;
    int unsigned upstream;
    int unsigned west;
    int unsigned above;
    int unsigned dst;
    int unsigned low_writer;
    int unsigned high_writer;
    int unsigned worm;
    int unsigned local_head;
    int unsigned heads[2];
    int unsigned low_nodes[$];
    int unsigned high_nodes[$];
    int unsigned low_others[$];
    int unsigned nodes[$];
    int unsigned pair[$];
    logic [31:0] values[$];
    logic [31:0] low_value;
    logic [31:0] high_value;
    logic [31:0] override_value;
    sr_epoch_t   active;
    sr_epoch_t   low_epoch;
    sr_epoch_t   high_epoch;
    sr_sb_word_t word;
    sr_route_t   routes[2];
    sr_epoch_t   carried[2];
    pin_flit_t   sent_flits[2];
    bit          labeling[2];
    bit          at_router[2];
    longint      stable_at;
    longint      word_cycle;
    longint      up_at;
    longint      start;
    longint      arrived;
    longint      took;
    int          step_held;
    int          step_writes;
    int          step_above;
    int          step_target;
    int          step_behind;
    int          step_routed;
    int          step_only_z;
    int          step_release;

    router = node_at(1, 1, 1, 1);
    upstream = node_at(1, 2, 1, 1);
    west = node_at(0, 1, 1, 1);
    above = node_at(1, 1, 2, 1);
    dst = node_at(Radix - 1, 1, 1, 1);
    low_writer = node_at(Radix - 1, Radix - 1, 1, Radix - 1);
    high_writer = node_at(2, 1, 2, 1);
    for (int n = 0; n < node_count; n++)
      if (coord_of(n, 2) <= 1) low_nodes.push_back(n);
      else high_nodes.push_back(n);
    foreach (low_nodes[i]) if (low_nodes[i] != router) low_others.push_back(low_nodes[i]);
    nodes.push_back(router);
    pair.push_back(above);
    pair.push_back(router);

    step_held = step_add("a worm from y+ holds the x+ output VC of R and a local head H waits for it");
    step_writes = step_add("six OVERRIDE writes: the lower part runs A + 1 to A + 6, R runs none");
    step_above = step_add("the z+ neighbor labels A + 15 with active A + 8 when the z+ link rises");
    step_target = step_add("R starts A + 7, seven ahead of its active epoch");
    step_behind = step_add("R sets behind in its words of A + 7");
    step_routed = step_add("F and G routed at the x- neighbor while it labels A + 7, after R's stable word of A + 7 reached it");
    step_only_z = step_add("F reaches R with z+ its only candidate, G behind it in the same VC");
    step_release = step_add("the worm's tail released once F and G reached R");

    fault_start();
    env.epoch_order_check = 1;
    // Nothing moves on purpose while R drains, so the stall watchdog waits longer
    env.stall_limit = 40000;

    // CUT AND WORM PATH

    foreach (low_nodes[i])
      if (coord_of(low_nodes[i], 2) == 1) link_down(low_nodes[i], PortZPlus, cycle + 1, 0);
    link_down(upstream, 0, cycle + 1, 2);
    wait_cycles(20);
    wait_group_settled(low_nodes, 6000, "lower part after the cut", low_epoch);
    wait_group_settled(high_nodes, 6000, "upper part after the cut", high_epoch);

    // EPOCHS OF THE PARTS

    // Each write names a neighbor across the cut, so the labels stay those of the cut
    low_value = '0;
    high_value = '0;
    for (int i = 0; !epoch_fits(low_epoch); i++) begin
      if (i >= 16) sr_tb_log::fail($sformatf("%s: lower part not moved to a fitting epoch", name));
      low_value[PortZPlus] = ~low_value[PortZPlus];
      apb_push(low_writer, OpWrite, RegOverride, low_value);
      low_epoch++;
      wait_group(low_nodes, low_epoch, 6000, "lower part");
    end
    for (int i = 0; 4'(high_epoch - low_epoch) != 4'd8; i++) begin
      if (i >= 16) sr_tb_log::fail($sformatf("%s: upper part not moved to A + 8", name));
      high_value[PortZMinus] = ~high_value[PortZMinus];
      apb_push(high_writer, OpWrite, RegOverride, high_value);
      high_epoch++;
      wait_group(high_nodes, high_epoch, 6000, "upper part");
    end
    active = low_epoch;
    $display("%s: lower part runs A = %0d, upper part runs %0d at cycle %0d", name, active, high_epoch, cycle);

    // R HELD SIX EPOCHS AHEAD

    hold_drain(name, router, upstream, dst, step_held, worm, local_head);
    log_words(router, 1);
    log_words(west, 0);
    override_value = '0;
    for (int step = 1; step <= 6; step++) begin
      override_value[3] = ~override_value[3];
      apb_push(router, OpWrite, RegOverride, override_value);
      start = cycle;
      wait_group(low_others, active + sr_epoch_t'(step), 6000, "lower part without R");
      $display("%s: %s runs epoch %0d from cycle %0d", name, env.node_str(west), run_epoch[west], run_cycle[west]);
    end
    words_show(name, router, 1, start, cycle);
    words_show(name, west, 0, start, cycle);
    read_registers(nodes, RegEpoch, values);
    $display("%s: router %s EPOCH %s after six writes", name, env.node_str(router), epoch_str(values[0]));
    if (run_epoch[router] == active && values[0][3:0] == active && values[0][7:4] == active + 4'd6)
      step_reached(step_writes, cycle);
    else steps_fail(name, $sformatf("router %s runs or left its held epochs", env.node_str(router)));

    // UPPER PART SEVEN AHEAD, THEN THE Z+ LINK

    log_words(router, PortZPlus);
    log_words(above, PortZMinus);
    watch_pin(west, 0);
    for (int step = 1; step <= 7; step++) begin
      high_value[PortZMinus] = ~high_value[PortZMinus];
      apb_push(high_writer, OpWrite, RegOverride, high_value);
      start = cycle;
      while (env.advertised[above] != active + sr_epoch_t'(8 + step)) begin
        if (cycle - start > 400)
          steps_fail(name, $sformatf("router %s never advertises epoch %0d", env.node_str(above), active + sr_epoch_t'(8 + step)));
        wait_cycles(1);
      end
    end
    up_at = cycle + 1;
    link_up_again(router, PortZPlus, up_at, 0);
    wait_cycles(2);
    read_registers(pair, RegEpoch, values);
    $display("%s: at the rise router %s EPOCH %s, router %s EPOCH %s", name, env.node_str(above), epoch_str(values[0]),
             env.node_str(router), epoch_str(values[1]));
    if (values[0][13:12] == 2'd1 && values[0][3:0] == active + 4'd8 && values[0][7:4] == active + 4'd15)
      step_reached(step_above, up_at);

    // F AND G FROM THE X- NEIGHBOR

    // R's stable word of A + 7 on its x- pins, then one link and two cycles for the neighbor to take it
    start = cycle;
    stable_at = -1;
    while (stable_at < 0) begin
      if (cycle - start > 4000) steps_fail(name, "R never shows stable labels of A + 7");
      next_cycle();
      stable_at = first_word(router, 1, up_at, active + 4'd7, WordStable, word);
    end
    while (cycle < stable_at + Cfg.LinkLatency + 2) next_cycle();
    for (int k = 0; k < 2; k++) heads[k] = env.add_packet(west, above, 0, 2, 0);
    start = cycle;
    at_router = '{0, 0};
    while (!(at_router[0] && at_router[1])) begin
      if (cycle - start > 2000) steps_fail(name, "F and G never reach R");
      next_cycle();
      for (int k = 0; k < 2; k++)
        if (!at_router[k] && env.packets[heads[k]].at_node == router && env.packets[heads[k]].hops > 0) begin
          at_router[k] = 1;
          routes[k] = env.packets[heads[k]].route;
          carried[k] = env.packets[heads[k]].epoch;
          void'(sent_flit(west, 0, heads[k], 0, sent_flits[k]));
          // The next-hop route is made in the cycle after the head is taken, and
          // the word on the pins a cycle later shows the router in that cycle
          void'(word_before(west, 0, env.packets[heads[k]].injected + 2, word));
          labeling[k] = word.epoch == active + 4'd7 && int'(word.stability) < int'(env.mesh.diameter);
        end
    end
    arrived = sent_flits[1].cycle + Cfg.LinkLatency;
    for (int k = 0; k < 2; k++)
      $display("%s: packet %0d (%s) taken at %s in cycle %0d, its neighbor %s labeling, sent to R in cycle %0d on VC %0d, route at R %s, epoch %0d",
               name, heads[k], k ? "G" : "F", env.node_str(west), env.packets[heads[k]].injected, labeling[k] ? "still" : "no longer",
               sent_flits[k].cycle, sent_flits[k].flit.vc, route_str(routes[k]), carried[k]);
    if (labeling[0] && labeling[1]) step_reached(step_routed, env.packets[heads[1]].injected);
    if (routes[0].cand_valid == 2'b01 && routes[0].cand_port[0] == sr_port_t'(PortZPlus + 1) &&
        sent_flits[0].flit.vc == sent_flits[1].flit.vc && sent_flits[1].cycle > sent_flits[0].cycle)
      step_reached(step_only_z, arrived);

    // The worm's tail, then the worm and H leave
    while (cycle < arrived + 2) next_cycle();
    env.inject_hold[upstream * 2] = 0;
    step_reached(step_release, cycle);
    step_reached(step_target, first_word(router, 1, up_at, active + 4'd7, WordAny, word));
    step_reached(step_behind, first_word(router, 1, up_at, active + 4'd7, WordBehind, word));
    words_show(name, router, 1, up_at, cycle);
    words_show(name, west, 0, up_at, cycle);
    word_cycle = word_before(router, PortZPlus, cycle, word);
    $display("%s: A = %0d, z+ link up in cycle %0d, R's stable word of A + 7 on its pins in cycle %0d, last word on z+ in cycle %0d epoch %0d behind %0d",
             name, active, up_at, stable_at, word_cycle, word.epoch, word.behind);
    word_cycle = word_before(above, PortZMinus, cycle, word);
    $display("%s: last word of %s toward R in cycle %0d, epoch %0d stability %0d behind %0d", name,
             env.node_str(above), word_cycle, word.epoch, word.stability, word.behind);
    steps_show(name);

    // EXPECTED OUTCOME

    wait_epoch_bound(name, up_at, 3000, took);
    wait_delivered(worm, 2000);
    wait_delivered(local_head, 2000);
    for (int k = 0; k < 2; k++) wait_delivered(heads[k], 2000);
    epoch_labels_check(name);
    fault_finish(name, nodes);
    steps_check(name);
  endtask

  // NODE REMOVAL OF A FLAGGED ROUTER

  // Heads sent toward the removed router from two cycles after the run, the
  // earliest a head allocated in the cycle of the run is on the pins
  function automatic void toward_check(string name, int unsigned n, int unsigned p, int unsigned gone, longint run);
    foreach (watched[i])
      if (watched[i].node == n && watched[i].port == p && watched[i].up && watched[i].flit.head &&
          watched[i].cycle >= run + 2) begin
        int unsigned id;
        int unsigned index;
        flit_id(watched[i].flit, id, index);
        sr_tb_log::fail($sformatf("[after_removal] %s: router %s sends the head of packet %0d toward removed router %s in cycle %0d, it ran an epoch with the router removed in cycle %0d",
                                  name, env.node_str(n), id, env.node_str(gone), watched[i].cycle, run));
      end
  endfunction

  // Router R is held in draining by a local head behind a worm whose tail its
  // source withholds, while seven OVERRIDE writes at its y- neighbor N take
  // R's target seven ahead. R's removal is commanded with the seventh, so N
  // runs that epoch with R removed. An eighth write makes N's epoch far for R,
  // N leaves R out and shows it alive, and a packet P for R is routed at N's
  // x- neighbor from those words. From N's run on no head may leave N toward
  // R, and nothing may reach R once its completion is seen.
  task automatic test_removal_flagged(string name);
    int unsigned router;
    int unsigned removed;
    int unsigned west;
    int unsigned worm_src;
    int unsigned worm_dst;
    int unsigned worm;
    int unsigned local_head;
    int unsigned packet;
    int unsigned others[$];
    int unsigned part[$];
    int unsigned nodes[$];
    int unsigned ends[$];
    logic [31:0] values[$];
    logic [31:0] override_value;
    sr_epoch_t   base;
    sr_epoch_t   carried;
    sr_sb_word_t word;
    sr_route_t   route;
    longint      start;
    longint      eighth;
    longint      release_at;
    longint      run;
    longint      rerun;
    longint      word_cycle;
    longint      arrive;
    longint      took;
    int          step_held;
    int          step_target;
    int          step_removal;
    int          step_run;
    int          step_behind;
    int          step_alive;
    int          step_routed;
    int          step_after;
    int          step_catch_up;
    int          step_rerun;

    router = node_at(1, 1, 1, 1);
    removed = neighbor_of(router, 2);
    west = neighbor_of(router, 1);
    worm_src = neighbor_of(removed, 1);
    worm_dst = node_at(Radix - 1, 2, 1, 1);
    for (int n = 0; n < node_count; n++) begin
      bit next_to;
      next_to = 0;
      for (int p = 0; p < int'(NumNetPorts); p++)
        if (port_exists(removed, p) && neighbor_of(removed, p) == n) next_to = 1;
      if (n != int'(removed)) others.push_back(n);
      if (n != int'(removed) && !next_to) part.push_back(n);
    end
    nodes.push_back(removed);
    ends.push_back(router);
    ends.push_back(removed);

    // The worm and H leave R on x+ alone
    route = env.mesh.route_at(node_coords(removed), PortLocal, 1'b0, 1'b1, node_coords(worm_dst), 2'd0, NetInc, 1'b0,
                              1'b0);
    `SR_CHECK(route.cand_valid == 2'b01 && route.cand_port[0] == sr_port_t'(1),
              $sformatf("%s: route at %s for %s is %s, not x+ alone", name, env.node_str(removed),
                        env.node_str(worm_dst), route_str(route)));

    step_held = step_add("a worm holds the x+ output VC of R and a local head H waits for it");
    step_target = step_add("N's part runs X + 1 to X + 7 while R runs none, R's target X + 7");
    step_removal = step_add("R's words of X + 7 advertise removal");
    step_run = step_add("N runs X + 7 with R removed in cycle r, y+ bit of alive clear");
    step_behind = step_add("the eighth write: X + 8 is far for R, which sets behind");
    step_alive = step_add("N shows stable labels of X + 8, does not run X + 8 while it leaves R out, and its x- neighbor runs X + 8");
    step_routed = step_add("P routed at the x- neighbor from N's word of X + 8");
    step_after = step_add("P arrives at N on x- after r while N leaves R out");
    step_catch_up = step_add("R runs X + 7 and starts X + 8 with removal");
    step_rerun = step_add("N runs the epoch it labels once R caught up, with R removed");

    fault_start();
    // Nothing moves on purpose while R drains, so the stall watchdog waits longer
    env.stall_limit = 40000;
    base = run_epoch[router];
    log_words(router, 2);
    log_words(removed, 3);
    watch_pin(router, 2);

    // R HELD, SEVEN WRITES AT N

    hold_drain(name, removed, worm_src, worm_dst, step_held, worm, local_head);
    override_value = '0;
    for (int step = 1; step <= 7; step++) begin
      override_value[PortZMinus] = ~override_value[PortZMinus];

      // The removal command and the seventh write reach both routers in one cycle
      if (step == 7) begin
        while (apb_ops[router].size() != 0 || apb_ops[removed].size() != 0) wait_cycles(1);
        env.node_removing(removed);
        env.set_node_removed(removed, 1'b1);
        apb_push(removed, OpWrite, RegRemoval, 32'h1);
        gone_node = removed;
        $display("%s: removal of router %s commanded at cycle %0d", name, env.node_str(removed), cycle);
      end
      apb_push(router, OpWrite, RegOverride, override_value);
      wait_group(others, base + sr_epoch_t'(step), 6000, "every router but R");
    end
    read_registers(nodes, RegEpoch, values);
    $display("%s: router %s EPOCH %s after seven writes", name, env.node_str(removed), epoch_str(values[0]));
    if (run_epoch[removed] == base && values[0][3:0] == base && values[0][7:4] == base + 4'd7)
      step_reached(step_target, cycle);
    step_reached(step_removal, first_word(removed, 3, 0, base + 4'd7, WordRemoval, word));

    // The word built in the cycle after the run is the first with settled set
    word_cycle = first_word(router, 2, 0, base + 4'd7, WordSettled, word);
    run = word_cycle - 2;
    if (word_cycle >= 0 && !word.alive[2] && !word.toward) step_reached(step_run, run);
    else steps_fail(name, $sformatf("router %s never runs X + 7 with R removed", env.node_str(router)));

    // EIGHTH WRITE

    override_value[PortZMinus] = ~override_value[PortZMinus];
    apb_push(router, OpWrite, RegOverride, override_value);
    eighth = cycle;
    wait_group(part, base + 4'd8, 8000, "routers not next to R");
    step_reached(step_behind, first_word(removed, 3, eighth, base + 4'd7, WordBehind, word));
    word_cycle = first_word(router, 2, eighth, base + 4'd8, WordStable, word);
    read_registers(ends, RegEpoch, values);
    $display("%s: router %s EPOCH %s, router %s EPOCH %s, stable word of N in cycle %0d with alive %b", name,
             env.node_str(router), epoch_str(values[0]), env.node_str(removed), epoch_str(values[1]), word_cycle,
             word.alive);
    // The issue's form of the case has R alive in these words and N labeling. A left-out
    // neighbor being removed now counts as faulty, and N drains while it leaves R out, so
    // only the run it holds is required, and R's bit is shown.
    $display("%s: N's stable word of X + 8 shows R %s", name, word.alive[2] ? "alive" : "dead");
    if (word_cycle >= 0 && values[0][13:12] != 2'd0 && values[0][7:4] == base + 4'd8 &&
        run_epoch[west] == base + 4'd8)
      step_reached(step_alive, cycle);

    // P FROM THE X- NEIGHBOR

    watch_pin(west, 0);
    packet = env.add_packet(west, removed, 1'b0, 2, 1'b0);
    start = cycle;
    while (sent_at(west, 0, packet, 0) < 0) begin
      if (cycle - start > 2000) steps_fail(name, "P never leaves the x- neighbor");
      next_cycle();
    end
    arrive = sent_at(west, 0, packet, 0) + Cfg.LinkLatency;
    route = env.packets[packet].route;
    carried = env.packets[packet].epoch;
    $display("%s: P = packet %0d taken at %s in cycle %0d, arrives at N in cycle %0d, route at N %s, epoch %0d", name,
             packet, env.node_str(west), env.packets[packet].injected, arrive, route_str(route), carried);
    if (carried == base + 4'd8) step_reached(step_routed, env.packets[packet].injected);
    void'(word_before(removed, 3, arrive, word));
    if (arrive > run && word.behind) step_reached(step_after, arrive);

    // P meets N's candidate toward R while R is still held
    start = cycle;
    while (cycle - start < 300) begin
      next_cycle();
      toward_check(name, router, 2, removed, run);
    end

    // R CATCHES UP

    env.inject_hold[worm_src * 2] = 0;
    release_at = cycle;
    start = cycle;
    rerun = -1;
    while (rerun < 0) begin
      if (cycle - start > 6000) steps_fail(name, "N never runs an epoch after R caught up");
      next_cycle();
      toward_check(name, router, 2, removed, run);
      foreach (word_log[i])
        if (word_log[i].node == router && word_log[i].port == 2 && word_log[i].cycle >= release_at &&
            word_log[i].word.settled >= 1 && word_log[i].word.epoch != base + 4'd7) begin
          word = word_log[i].word;
          rerun = word_log[i].cycle - 2;
          break;
        end
    end
    if (!word.alive[2]) step_reached(step_rerun, rerun);
    $display("%s: worm's tail released in cycle %0d, N runs epoch %0d in cycle %0d by its words", name, release_at,
             word.epoch, rerun);
    step_reached(step_catch_up, first_word(removed, 3, release_at, base + 4'd8, WordRemoval, word));
    steps_show(name);

    // EXPECTED OUTCOME

    start = cycle;
    while (cycle - start < 3000 && !env.packets[packet].sunk) begin
      next_cycle();
      toward_check(name, router, 2, removed, run);
    end
    wait_epoch(20000, took);
    wait_cycles(500);
    toward_check(name, router, 2, removed, run);
    fault_finish(name, ends);
    $display("%s: REMOVAL bit 1 seen set at cycle %0d, P %s", name, gone_seen,
             env.packets[packet].sunk ? "sunk with a routing-failure record" : "not sunk");
    `SR_CHECK(gone_seen >= 0, $sformatf("%s: REMOVAL bit 1 of %s never seen set", name, env.node_str(removed)));
    if (!env.packets[packet].sunk)
      sr_tb_log::fail($sformatf("[after_removal] %s: P (packet %0d) was not sent toward R before the run and has no routing-failure record",
                                name, packet));
    sr_tb_log::checks++;
    steps_check(name);
  endtask

  // FLAGGED PAIR AND A RE-ROUTED HEAD

  // EPOCH shows draining with these epochs
  function automatic bit draining_at(logic [31:0] value, sr_epoch_t active, sr_epoch_t target);
    return value[13:12] == 2'd2 && value[3:0] == active && value[7:4] == target && value[11:8] == target;
  endfunction

  // The drains of N's x+ neighbor S and y+ neighbor R are held while eight
  // OVERRIDE writes at N take the rest of the mesh to X0 + 8, which is far
  // for S and R. N leaves both out as flagged and drains with its run held.
  // P, routed toward N at its x- neighbor W from N's word of X0 + 6, waits
  // there for credits until then, so N re-routes it from its word of X0 + 8.
  task automatic test_flagged_pair_reroute(string name);
    int unsigned   router;
    int unsigned   east;
    int unsigned   north;
    int unsigned   west;
    int unsigned   dst;
    int unsigned   east_dst;
    int unsigned   north_src;
    int unsigned   north_dst;
    int unsigned   east_worm;
    int unsigned   east_head;
    int unsigned   north_worm;
    int unsigned   north_head;
    int unsigned   fills[2];
    int unsigned   packet;
    int unsigned   east_vc;
    int unsigned   north_vc;
    int unsigned   others[$];
    int unsigned   around[$];
    int unsigned   pair[$];
    int unsigned   nodes[$];
    int unsigned   sender[$];
    int unsigned   ends[$];
    int unsigned   records_from;
    int            link;
    logic [31:0]   values[$];
    logic [31:0]   override_value;
    sr_epoch_t     base;
    sr_epoch_t     carried;
    sr_route_t     route;
    sr_sb_word_t   word;
    record_entry_t found[$];
    longint        start;
    longint        taken;
    longint        arrive;
    longint        record_at;
    longint        drain_at;
    longint        freed;
    longint        took;
    int            step_east;
    int            step_north;
    int            step_six;
    int            step_waits;
    int            step_seven;
    int            step_behind;
    int            step_drains;
    int            step_leaves;
    int            step_arrives;

    router = node_at(1, 1, 1, 1);
    east = neighbor_of(router, 0);
    north = neighbor_of(router, 2);
    west = neighbor_of(router, 1);
    dst = neighbor_of(east, 2);
    east_dst = neighbor_of(east, PortZPlus);
    north_src = neighbor_of(north, 1);
    north_dst = neighbor_of(north, PortZPlus);
    for (int n = 0; n < node_count; n++) if (n != int'(east) && n != int'(north)) others.push_back(n);
    foreach (others[i]) if (others[i] != west) around.push_back(others[i]);
    pair.push_back(east);
    pair.push_back(north);
    nodes.push_back(router);
    sender.push_back(west);
    ends.push_back(router);
    ends.push_back(east);
    ends.push_back(north);

    step_east = step_add("a worm holds the z+ output VC of S and a local head at S waits for it");
    step_north = step_add("a worm holds the z+ output VC of R and a local head at R waits for it");
    step_six = step_add("six OVERRIDE writes: every router but S and R runs X0 + 1 to X0 + 6, S and R run none");
    step_waits = step_add("W holds no credit for VC0 of class 0 toward N, and P waits at W, taken after N's stable word of X0 + 6 reached W");
    step_seven = step_add("the seventh write: every router but S, R and W runs X0 + 7 with P still at W, S and R drain X0 + 7 with active X0");
    step_behind = step_add("the eighth write: S and R set behind in their words of X0 + 7");
    step_drains = step_add("N drains X0 + 8 with active X0 + 7 and its run held");
    step_leaves = step_add("P leaves W with epoch X0 + 6 and a route at N whose first candidate is x+");
    step_arrives = step_add("P reaches N on x- while N drains X0 + 8, its epoch older than N's active");

    // Each local head's only candidate is z+, as the worm's at that router
    route = env.mesh.route_at(node_coords(east), PortLocal, 1'b0, 1'b1, node_coords(east_dst), 2'd0, NetInc, 1'b0, 1'b0);
    east_vc = ref_vc(NumDims, route.plane, route.net, sr_port_t'(PortZPlus + 1));
    if (route.cand_valid != 2'b01 || route.cand_port[0] != sr_port_t'(PortZPlus + 1))
      steps_fail(name, $sformatf("route at S for %s is %s, not z+ alone", env.node_str(east_dst), route_str(route)));
    route = env.mesh.route_at(node_coords(north), PortLocal, 1'b0, 1'b1, node_coords(north_dst), 2'd0, NetInc, 1'b0, 1'b0);
    north_vc = ref_vc(NumDims, route.plane, route.net, sr_port_t'(PortZPlus + 1));
    if (route.cand_valid != 2'b01 || route.cand_port[0] != sr_port_t'(PortZPlus + 1))
      steps_fail(name, $sformatf("route at R for %s is %s, not z+ alone", env.node_str(north_dst), route_str(route)));

    fault_start();
    // Nothing moves on purpose while S and R drain, so the stall watchdog waits longer
    env.stall_limit = 40000;
    base = run_epoch[router];
    records_from = record_log.size();
    log_words(router, 1);
    log_words(east, 1);
    log_words(north, 3);
    log_words(west, 0);
    watch_pin(west, 0);
    watch_pin(west, 2);
    watch_pin(router, 0);
    watch_pin(router, 2);
    $display("%s: N %s, S %s, R %s, W %s, X %s, X0 = %0d", name, env.node_str(router), env.node_str(east),
             env.node_str(north), env.node_str(west), env.node_str(dst), base);

    // S AND R HELD, SIX WRITES AT N

    hold_drain_at(name, east, router, east_dst, PortZPlus, east_vc, step_east, east_worm, east_head);
    hold_drain_at(name, north, north_src, north_dst, PortZPlus, north_vc, step_north, north_worm, north_head);
    override_value = '0;
    for (int step = 1; step <= 6; step++) begin
      override_value[PortZMinus] = ~override_value[PortZMinus];
      apb_push(router, OpWrite, RegOverride, override_value);
      wait_group(others, base + sr_epoch_t'(step), 6000, "every router but S and R");
    end
    read_registers(pair, RegEpoch, values);
    $display("%s: after six writes S EPOCH %s, R EPOCH %s", name, epoch_str(values[0]), epoch_str(values[1]));
    if (run_epoch[east] == base && run_epoch[north] == base && values[0][3:0] == base && values[1][3:0] == base &&
        values[0][7:4] == base + 4'd6 && values[1][7:4] == base + 4'd6)
      step_reached(step_six, cycle);
    else steps_fail(name, "S or R runs an epoch or does not target X0 + 6");

    // P AT W

    // Credits from N to W are kept back, so a 17-flit and a 1-flit packet
    // take VC0 of class 0 to its share limit and P waits allocated for credit
    link = sr_tb_hold::find($sformatf("tb_mesh.g_node[%0d].g_dim[0].g_link.u_link", west));
    if (link < 0) steps_fail(name, "no link partner enrolled for the x+ link of W");
    sr_tb_hold::min_cycles = 0;
    sr_tb_hold::max_cycles = 0;
    sr_tb_hold::frozen = 1;
    sr_tb_hold::to_a = 1;
    sr_tb_hold::link = link;
    wait_cycles(2);
    fills[0] = env.add_packet(west, dst, 1'b0, MaxFlits, 1'b0);
    fills[1] = env.add_packet(west, dst, 1'b0, 1, 1'b0);
    start = cycle;
    while (sent_at(west, 0, fills[1], 1) < 0) begin
      if (cycle - start > 2000) steps_fail(name, "the fills never leave W on x+");
      next_cycle();
    end
    packet = env.add_packet(west, dst, 1'b0, 2, 1'b0);
    start = cycle;
    while (env.packets[packet].state != PacketInNetwork) begin
      if (cycle - start > 500) steps_fail(name, "W never takes P");
      next_cycle();
    end
    taken = env.packets[packet].injected;
    wait_cycles(100);
    void'(word_before(router, 1, taken - Cfg.LinkLatency - 2, word));
    $display("%s: P = packet %0d taken at W in cycle %0d, N's last word toward W by then epoch %0d count %0d", name,
             packet, taken, word.epoch, word.stability);
    if (!(sent_at(west, 0, fills[0], 0) >= 0 && word.epoch == base + 4'd6 &&
          int'(word.stability) == int'(env.mesh.diameter) && sent_at(west, 0, packet, 0) < 0 &&
          sent_at(west, 2, packet, 0) < 0))
      steps_fail(name, "P was not taken at W after N's stable word of X0 + 6, or did not wait there");

    // W's output VC toward N is held by P from then on, as toward in W's words shows
    void'(word_before(west, 0, cycle, word));
    $display("%s: W's last word toward N, epoch %0d count %0d toward %0d", name, word.epoch, word.stability,
             word.toward);
    if (word.toward) step_reached(step_waits, taken);
    else steps_fail(name, "W's words toward N show no output VC held, so P was not allocated there");

    // SEVENTH WRITE

    // W is not required to run. It stays in draining for as long as P waits
    // there allocated and unsent, though such a head is no old-epoch head.
    override_value[PortZMinus] = ~override_value[PortZMinus];
    apb_push(router, OpWrite, RegOverride, override_value);
    wait_group(around, base + 4'd7, 6000, "every router but S, R and W");
    read_registers(sender, RegEpoch, values);
    void'(word_before(west, 0, cycle, word));
    $display("%s: after seven writes W EPOCH %s, toward %0d in its last word toward N", name, epoch_str(values[0]),
             word.toward);
    read_registers(pair, RegEpoch, values);
    $display("%s: after seven writes S EPOCH %s, R EPOCH %s", name, epoch_str(values[0]), epoch_str(values[1]));
    if (sent_at(west, 0, packet, 0) < 0 && sent_at(west, 2, packet, 0) < 0 && run_epoch[east] == base &&
        run_epoch[north] == base && draining_at(values[0], base, base + 4'd7) && draining_at(values[1], base, base + 4'd7))
      step_reached(step_seven, cycle);
    else steps_fail(name, "S and R do not drain X0 + 7 with active X0, or P left W");

    // EIGHTH WRITE

    override_value[PortZMinus] = ~override_value[PortZMinus];
    apb_push(router, OpWrite, RegOverride, override_value);
    start = cycle;
    drain_at = -1;
    while (drain_at < 0) begin
      if (cycle - start > 4000) begin
        read_registers(nodes, RegEpoch, values);
        steps_fail(name, $sformatf("N never drains X0 + 8 with active X0 + 7, EPOCH %s", epoch_str(values[0])));
      end
      read_registers(nodes, RegEpoch, values);
      if (draining_at(values[0], base + 4'd7, base + 4'd8)) drain_at = cycle;
    end
    wait_cycles(300);
    read_registers(nodes, RegEpoch, values);
    $display("%s: N drains X0 + 8 from cycle %0d, EPOCH %s 300 cycles later", name, drain_at, epoch_str(values[0]));
    if (draining_at(values[0], base + 4'd7, base + 4'd8)) step_reached(step_drains, drain_at);
    if (first_word(east, 1, start, base + 4'd7, WordBehind, word) >= 0 &&
        first_word(north, 3, start, base + 4'd7, WordBehind, word) >= 0)
      step_reached(step_behind, cycle);
    else steps_fail(name, "S or R never sets behind in its words of X0 + 7");

    // P LEAVES W

    sr_tb_hold::frozen = 0;
    start = cycle;
    while (sent_at(west, 0, packet, 0) < 0) begin
      if (cycle - start > 500) steps_fail(name, "P never leaves W on x+ once credits return");
      next_cycle();
    end
    route = env.packets[packet].route;
    carried = env.packets[packet].epoch;
    $display("%s: P leaves W in cycle %0d with epoch %0d, route at N %s", name, sent_at(west, 0, packet, 0), carried,
             route_str(route));
    if (carried == base + 4'd6 && route.cand_valid[0] && route.cand_port[0] == sr_port_t'(1))
      step_reached(step_leaves, sent_at(west, 0, packet, 0));
    arrive = -1;
    while (arrive < 0) begin
      if (cycle - start > 600) steps_fail(name, "P's head never reaches N's x- pins");
      next_cycle();
      if (flit_in[router][1].valid && link_up[router][1] && flit_is(flit_in[router][1], packet, 0)) arrive = cycle;
    end
    read_registers(nodes, RegEpoch, values);
    $display("%s: P's head on N's x- pins in cycle %0d, N EPOCH %s", name, arrive, epoch_str(values[0]));
    if (draining_at(values[0], base + 4'd7, base + 4'd8) && epoch_newer(values[0][3:0], carried))
      step_reached(step_arrives, arrive);
    steps_check(name);

    // EXPECTED OUTCOME

    // RECORD_COUNT of N is read in every transfer while P is at N, so a
    // routing-failure record is seen within two cycles of entering the queue
    mgmt_poll = 0;
    record_at = -1;
    while (record_at < 0 && env.packets[packet].state == PacketInNetwork && env.packets[packet].at_node == router &&
           cycle < arrive + 400) begin
      read_registers(nodes, RegRecordCount, values);
      if (values[0] != 0) record_at = cycle;
    end
    mgmt_poll = 1;
    if (record_at >= 0) begin
      packet_records_since(router, records_from, found);
      foreach (found[i]) $display("%s: record at N, %s", name, record_text(found[i]));
      sr_tb_log::fail($sformatf("[flagged_reroute] %s: P (packet %0d) reached N on x- in cycle %0d and N pushed a record by cycle %0d (%0d cycles later): %s, expected P delivered with no record",
                                name, packet, arrive, record_at, record_at - arrive,
                                found.size() != 0 ? record_text(found[0]) : "not read"));
    end
    start = cycle;
    while (env.packets[packet].state != PacketDelivered) begin
      if (cycle - start > 2000 || env.packets[packet].state != PacketInNetwork)
        sr_tb_log::fail($sformatf("[flagged_reroute] %s: P (packet %0d) reached N in cycle %0d and is %s at %s after %0d cycles, expected delivered",
                                  name, packet, arrive, env.packets[packet].state.name(),
                                  env.node_str(env.packets[packet].at_node), cycle - arrive));
      wait_cycles(1);
    end
    begin
      pin_flit_t  exit_flit;
      sr_header_t header;
      for (int p = 0; p <= 2; p += 2)
        if (sent_flit(router, p, packet, 0, exit_flit)) begin
          header = exit_flit.flit.data[HeaderWidth-1:0];
          $display("%s: P leaves N on port %0d in cycle %0d with epoch %0d", name, p + 1, exit_flit.cycle,
                   header.epoch);
        end
    end
    $display("%s: P delivered at %s in cycle %0d after %0d hops, %0d cycles after it reached N", name,
             env.node_str(dst), env.packets[packet].delivered, env.packets[packet].hops,
             env.packets[packet].delivered - arrive);
    sr_tb_log::checks++;

    // S AND R RELEASED

    freed = cycle;
    env.inject_hold[router * 2] = 0;
    env.inject_hold[north_src * 2] = 0;
    wait_epoch_bound(name, freed, 3000, took);
    foreach (fills[i]) wait_delivered(fills[i], 2000);
    wait_delivered(east_worm, 2000);
    wait_delivered(east_head, 2000);
    wait_delivered(north_worm, 2000);
    wait_delivered(north_head, 2000);
    epoch_labels_check(name);
    fault_finish(name, ends);
    found.delete();
    for (int i = records_from; i < record_log.size(); i++)
      if (record_log[i].high[28:26] != RecordEpochChange) found.push_back(record_log[i]);
    `SR_CHECK(found.size() == 0, $sformatf("%s: %0d packet records, the first at router %s: %s", name, found.size(),
                                          found.size() != 0 ? env.node_str(found[0].node) : "",
                                          found.size() != 0 ? record_text(found[0]) : ""));
  endtask

  // JOIN OVER TWO LINKS

  // Flits of one packet sent on a watched pin
  function automatic int unsigned packet_flits_sent(int unsigned n, int unsigned p, int unsigned id);
    int unsigned count;
    count = 0;
    foreach (watched[i]) begin
      int unsigned flit_packet;
      int unsigned flit_index;
      if (watched[i].node != n || watched[i].port != p || !watched[i].up) continue;
      flit_id(watched[i].flit, flit_packet, flit_index);
      if (flit_packet == id) count++;
    end
    return count;
  endfunction

  // Router L above W and its x- neighbor S form a part of their own, joined
  // to the rest by L's x+ link to M alone. L's drain is held by a local head
  // behind a worm from S to X, the x+ neighbor of W. Writes at L and then at
  // W leave L active on E - 9 with its target E - 2 and W's part on E. The y+
  // link of W then rises, W drains E + 1 without L, and a packet P for L
  // reaches W from X with y+ its only candidate, followed in its VC by Q, 32
  // flits for W. The worm's tail is released only once Q's tail has left X,
  // which stands for the worm queued behind Q.
  task automatic test_join_two_links(string name);
    int unsigned x_plus;
    int unsigned x_minus;
    int unsigned y_plus;
    int unsigned y_minus;
    int unsigned z_minus;
    int unsigned router;
    int unsigned losing;
    int unsigned source;
    int unsigned east;
    int unsigned seam;
    int unsigned south;
    int unsigned worm;
    int unsigned local_head;
    int unsigned packet;
    int unsigned queued;
    int unsigned all_nodes[$];
    int unsigned around[$];
    int unsigned others[$];
    int unsigned rest[$];
    int unsigned nodes[$];
    int unsigned wrong;
    logic [31:0] values[$];
    logic [31:0] override_value;
    string       note;
    sr_epoch_t   base;
    sr_epoch_t   active;
    sr_epoch_t   epoch;
    sr_sb_word_t word;
    sr_route_t   route;
    pin_flit_t   head_flits[2];
    pin_flit_t   tail_flit;
    longint      writes_done;
    longint      up_at;
    longint      router_up;
    longint      started;
    longint      stable_at;
    longint      queued_at;
    longint      limit;
    longint      tail_at;
    longint      release_at;
    longint      start;
    longint      took;
    int unsigned skew;
    int          step_held;
    int          step_writes;
    int          step_parts;
    int          step_rise;
    int          step_behind;
    int          step_drains;
    int          step_routed;
    int          step_queued;

    x_plus = 0;
    x_minus = 1;
    y_plus = 2;
    y_minus = 3;
    z_minus = 5;
    router = node_at(1, 1, 1, 1);
    losing = neighbor_of(router, y_plus);
    source = neighbor_of(losing, x_minus);
    east = neighbor_of(router, x_plus);
    seam = neighbor_of(losing, x_plus);
    south = neighbor_of(east, y_minus);
    for (int n = 0; n < node_count; n++) begin
      all_nodes.push_back(n);
      if (n != int'(losing)) around.push_back(n);
      if (n == int'(losing) || n == int'(source) || n == int'(seam)) continue;
      others.push_back(n);
      if (n != int'(router)) rest.push_back(n);
    end
    nodes.push_back(router);
    nodes.push_back(losing);

    step_held = step_add("a worm from S holds L's x+ output VC toward M and a local head H at L waits for it");
    step_writes = step_add("seven OVERRIDE writes at L: every other router runs A + 1 to A + 7, L runs none");
    step_parts = step_add("two OVERRIDE writes at W: W's part idle on E = A + 9 but M, L active E - 9 and target E - 2 with behind set, S idle on E - 2");
    step_rise = step_add("the y+ link of W rises at both ends and W starts E + 1 at the rise");
    step_behind = step_add("L holds its trigger: target E - 2, words with behind set");
    step_drains = step_add("W drains E + 1 with its run held and W's part less W and M runs E + 1");
    step_routed = step_add("P routed at X from W's stable word of E + 1 reaches W with y+ its only candidate");
    step_queued = step_add("Q follows P in the same VC on X's x- port");

    fault_start();
    env.epoch_order_check = 1;
    // The worm and P wait on purpose for most of the case, so both watchdogs wait longer
    env.stall_limit = 40000;
    env.e2e_timeout = 60000;

    // CUT

    // S and L keep their x links only, and the x- link of X's y- neighbor
    // falls, so Q can reach W only through X on P's VC
    for (int p = y_plus; p < int'(NumNetPorts); p++) begin
      if (port_exists(source, p)) link_down(source, p, cycle + 1, 0);
      if (port_exists(losing, p)) link_down(losing, p, cycle + 1, 0);
    end
    link_down(south, x_minus, cycle + 1, 0);
    wait_cycles(20);
    wait_group_settled(all_nodes, 6000, "mesh after the cut", base);
    $display("%s: W %s, L %s, S %s, X %s, M %s, Q from %s, mesh on epoch %0d at cycle %0d", name, env.node_str(router),
             env.node_str(losing), env.node_str(source), env.node_str(east), env.node_str(seam), env.node_str(south),
             base, cycle);
    log_words(router, x_plus);
    log_words(losing, x_plus);
    log_words(losing, y_minus);
    log_words(seam, x_minus);

    // L HELD SEVEN AHEAD

    hold_drain(name, losing, source, east, step_held, worm, local_head);
    active = run_epoch[losing];
    override_value = '0;
    for (int step = 1; step <= 7; step++) begin
      override_value[z_minus] = ~override_value[z_minus];
      apb_push(losing, OpWrite, RegOverride, override_value);
      wait_group(around, active + sr_epoch_t'(step), 6000, "every router but L", name);
    end
    read_registers(nodes, RegEpoch, values);
    $display("%s: A = %0d, L EPOCH %s after seven writes", name, active, epoch_str(values[1]));
    if (run_epoch[losing] == active && values[1][3:0] == active && values[1][7:4] == active + 4'd7)
      step_reached(step_writes, cycle);
    else steps_fail(name, "L runs or left its held epochs");

    // W'S PART TWO AHEAD OF L'S TARGET

    writes_done = cycle;
    epoch = active + 4'd9;
    override_value = '0;
    for (int step = 8; step <= 9; step++) begin
      override_value[y_plus] = ~override_value[y_plus];
      apb_push(router, OpWrite, RegOverride, override_value);
      wait_group(others, active + sr_epoch_t'(step), 6000, "W's part less M", name);
    end
    read_registers(all_nodes, RegEpoch, values);
    wrong = 0;
    foreach (values[n]) begin
      bit fits;
      if (n == int'(losing))
        fits = values[n][13:12] != 2'd0 && values[n][3:0] == epoch - 4'd9 && values[n][7:4] == epoch - 4'd2;
      else if (n == int'(source)) fits = values[n][13:12] == 2'd0 && values[n][3:0] == epoch - 4'd2;
      else if (n == int'(seam)) fits = values[n][7:4] == epoch;
      else fits = values[n][13:12] == 2'd0 && values[n][3:0] == epoch;
      note = "";
      if (!fits) note = ", not as stated";
      if (n == int'(losing) || n == int'(source) || n == int'(seam) || n == int'(router) || (!fits && wrong < 8))
        $display("%s: router %s EPOCH %s%s", name, env.node_str(n), epoch_str(values[n]), note);
      if (!fits) wrong++;
    end
    if (first_word(losing, x_plus, writes_done, epoch - 4'd2, WordBehind, word) < 0) wrong++;
    if (wrong != 0) steps_fail(name, $sformatf("%0d routers not at the stated epochs before the rise, E = %0d", wrong, epoch));
    step_reached(step_parts, cycle);

    // STEP 1, THE Y+ LINK OF W RISES

    up_at = cycle + 1;
    skew = $urandom_range(1);
    if ($urandom_range(1)) begin
      link_up_again(router, y_plus, up_at, skew);
      router_up = up_at;
    end else begin
      link_up_again(losing, y_minus, up_at, skew);
      router_up = up_at + skew;
    end
    start = cycle;
    started = -1;
    while (started < 0) begin
      if (cycle - start > 200) steps_fail(name, "W never advertises E + 1 after the rise");
      next_cycle();
      started = first_word(router, x_plus, up_at, epoch + 4'd1, WordAny, word);
    end
    $display("%s: W's end up in cycle %0d, first word of E + 1 = %0d on its pins in cycle %0d", name, router_up,
             epoch + 4'd1, started);
    if (started - router_up <= 12) step_reached(step_rise, started);

    // W drains E + 1 while it leaves L out
    start = cycle;
    stable_at = -1;
    while (stable_at < 0) begin
      if (cycle - start > 4000) steps_fail(name, "W never shows stable labels of E + 1");
      next_cycle();
      stable_at = first_word(router, x_plus, up_at, epoch + 4'd1, WordStable, word);
    end
    wait_group(rest, epoch + 4'd1, 6000, "W's part less W and M", name);
    read_registers(nodes, RegEpoch, values);
    $display("%s: W's stable word of E + 1 on its pins in cycle %0d, W EPOCH %s, L EPOCH %s", name, stable_at,
             epoch_str(values[0]), epoch_str(values[1]));
    if (values[0][13:12] == 2'd2 && values[0][3:0] == epoch && values[0][7:4] == epoch + 4'd1 &&
        first_word(router, x_plus, up_at, epoch + 4'd1, WordSettled, word) < 0)
      step_reached(step_drains, cycle);
    void'(word_before(losing, y_minus, cycle, word));
    if (values[1][3:0] == epoch - 4'd9 && values[1][7:4] == epoch - 4'd2 && word.epoch == epoch - 4'd2 &&
        word.behind && first_word(losing, y_minus, up_at, epoch - 4'd2, WordAny, word) >= 0)
      step_reached(step_behind, cycle);

    // STEP 2, P AND Q FROM X

    watch_pin(east, x_minus);
    watch_pin(router, y_plus);
    packet = env.add_packet(east, losing, 1'b0, 2, 1'b0);
    start = cycle;
    while (!sent_flit(east, x_minus, packet, 0, head_flits[0])) begin
      if (cycle - start > 1000) steps_fail(name, "P never leaves X on x-");
      next_cycle();
    end

    // The NI model takes directed packets of up to 17 flits, so Q's length is set once it is queued
    queued = env.add_packet(south, router, 1'b0, MaxFlits, 1'b0);
    env.packets[queued].flits = 32;
    queued_at = cycle;
    route = env.packets[packet].route;
    $display("%s: P = packet %0d taken at X in cycle %0d, sent on x- in cycle %0d on VC %0d, route at W %s, epoch %0d",
             name, packet, env.packets[packet].injected, head_flits[0].cycle, head_flits[0].flit.vc, route_str(route),
             env.packets[packet].epoch);
    if (env.packets[packet].epoch == epoch + 4'd1 && route.cand_valid == 2'b01 &&
        route.cand_port[0] == sr_port_t'(y_plus + 1))
      step_reached(step_routed, head_flits[0].cycle + Cfg.LinkLatency);
    start = cycle;
    while (!sent_flit(east, x_minus, queued, 0, head_flits[1])) begin
      if (cycle - start > 1000) steps_fail(name, "Q never leaves X on x-");
      next_cycle();
    end
    void'(sent_flit(east, x_minus, packet, 1, tail_flit));
    $display("%s: Q = packet %0d sent on x- of X in cycle %0d on VC %0d, P's tail in cycle %0d", name, queued,
             head_flits[1].cycle, head_flits[1].flit.vc, tail_flit.cycle);
    if (head_flits[1].flit.vc == head_flits[0].flit.vc && tail_flit.cycle > 0 &&
        head_flits[1].cycle > tail_flit.cycle)
      step_reached(step_queued, head_flits[1].cycle);
    steps_show(name);

    // STEP 3, L'S DRAIN RELEASED ONCE Q'S TAIL HAS LEFT X

    // L cannot run before the release, so a release later than the bound after Q misses it. A failing
    // wait goes on until W has drained for 16,000 cycles, to show how long the hang lasts.
    limit = queued_at + 3000;
    tail_at = -1;
    while (tail_at < 0) begin
      if (cycle > limit && cycle > stable_at + 16000) break;
      next_cycle();
      tail_at = sent_at(east, x_minus, queued, 1);
    end
    if (tail_at < 0 || tail_at > limit) begin
      read_registers(nodes, RegEpoch, values);
      note = "still at X";
      if (tail_at >= 0) note = $sformatf("left X in cycle %0d", tail_at);
      $display("%s: P at %s, its head on W's y+ pins in cycle %0d (-1 for never), %0d of Q's 32 flits sent into W, Q's tail %s",
               name, env.node_str(env.packets[packet].at_node), sent_at(router, y_plus, packet, 0),
               packet_flits_sent(east, x_minus, queued), note);
      note = "ran nothing";
      if (first_word(router, x_plus, up_at, epoch + 4'd1, WordSettled, word) >= 0) note = "ran E + 1";
      $display("%s: W EPOCH %s, W %s since the rise, %0d cycles after its stable word of E + 1", name,
               epoch_str(values[0]), note, cycle - stable_at);
      $display("%s: L EPOCH %s, L runs epoch %0d, A = %0d", name, epoch_str(values[1]), run_epoch[losing], active);
      epoch_hang(name, up_at);
    end
    env.inject_hold[source * 2] = 0;
    release_at = cycle;
    $display("%s: Q's tail left X in cycle %0d, the worm's tail released in cycle %0d", name, tail_at, release_at);

    // EXPECTED OUTCOME

    wait_epoch_bound(name, release_at, 3000, took);
    wait_delivered(packet, 2000);
    wait_delivered(queued, 2000);
    wait_delivered(worm, 2000);
    wait_delivered(local_head, 2000);
    $display("%s: P sent on W's y+ in cycle %0d with epoch %0d, delivered in cycle %0d", name,
             sent_at(router, y_plus, packet, 0), env.packets[packet].epoch, env.packets[packet].delivered);
    epoch_labels_check(name);
    fault_finish(name, nodes);
    steps_check(name);
  endtask

  // MAIN

  initial begin
    string       test_name;
    string       scenario;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_budget)) cycle_budget = 100_000;
    node_count = NumNodes;
    sr_tb_log::test_name = test_name;
    sr_tb_log::seed = seed;
    void'($urandom(seed));
    for (int n = 0; n < node_count; n++)
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        link_enable[n][p] = 0;
        link_rise[n][p] = 0;
        cut_armed[n][p] = 0;
      end
    for (int n = 0; n < node_count; n++) begin
      reset_at[n] = -1;
      release_at[n] = -1;
      reset_apb[n] = ApbIdle;
      rejoin_run[n] = -1;
      change_low[n] = -1;
      for (int c = 0; c < 2; c++) begin
        first_offer[n][c] = -1;
        first_take[n][c] = -1;
        first_take_id[n][c] = -1;
      end
    end
    env = new(NumDims, Radix);
    $display("mesh %0dD radix %0d, %0d routers, test %s scenario %s seed %0d", NumDims, Radix,
             NumNodes, test_name, scenario, seed);

    case (scenario)
      "latency":           test_latency();
      "streaming":         test_streaming();
      "single_vc_stream":  test_single_vc_stream();
      "uniform_3d":        test_uniform("uniform_3d", 1000, 2000, 0, "of_bisection_bound", 0.60);
      "uniform_4d":        test_uniform("uniform_4d", 1000, 1500, 20, "flits/node/cycle", 0.0);
      "o1_response_drain": test_o1_response_drain();
      "o2_many_to_one":    test_o2_many_to_one();
      "o3_back_to_back":   test_o3_back_to_back();
      "backpressure":      test_backpressure();
      "reset_traffic":     test_reset_traffic();
      "link_down_interior": test_link_down(test_name, interior_node(), 0);
      "link_down_edge":     test_link_down(test_name, node_at(0, Radix - 1, NumDims == 4 ? 0 : 1, NumDims == 4 ? 1 : 0),
                                         NumDims == 4 ? 6 : 4);
      "link_down_corner":   test_link_down(test_name, 0, NumDims == 4 ? 4 : 2);
      "two_hops_past":      test_two_hops_past();
      "next_to_destination": test_next_to_destination();
      "edge_corner":        test_edge_corner();
      "two_adjacent_nodes": test_two_adjacent_nodes();
      "ordered_epoch_change": test_ordered_epoch_change();
      "every_flit":         test_every_flit();
      "link_flap":          test_link_flap();
      "node_removal":       test_node_removal();
      "trigger_labeling":   test_second_trigger(1'b0);
      "trigger_drain":      test_second_trigger(1'b1);
      "three_faulty_nodes": test_three_faulty_nodes();
      "router_reset_alone": test_router_reset_alone(test_name);
      "counters":           test_counters(test_name);
      "join_8":             test_join(test_name, 8);
      "join_9":             test_join(test_name, 9);
      "far_face_turn":      test_far_face_turn();
      "removal_allocated":  test_removal_allocated();
      "removal_fallback":   test_removal_fallback(test_name);
      "cut_record_once":    test_cut_record_once(test_name);
      "cut_record_poisoned": test_cut_record_poisoned(test_name);
      "link_flap_burst":    test_link_flap_burst(test_name);
      "far_epoch_drain":    test_far_epoch_drain(test_name);
      "seven_ahead_far":    test_seven_ahead_far(test_name);
      "removal_flagged":    test_removal_flagged(test_name);
      "flagged_pair_reroute": test_flagged_pair_reroute(test_name);
      "join_two_links":     test_join_two_links(test_name);
      default:             sr_tb_log::fail($sformatf("unknown scenario %s", scenario));
    endcase

    `SR_CHECK(sr_tb_log::checks > 0, "no check was made");
    $display("checks made: %0d, cycles: %0d", sr_tb_log::checks, cycle);
    $display("TEST PASS %s", test_name);
    $finish;
  end

endmodule
