module sr_tb_stall
  import sr_pkg::*;
  import sr_tb_pkg::*;
#(
    parameter int unsigned NumDims = 3,
    parameter int unsigned Radix = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input longint         cycle_i,
    input sr_flit_t       [2*NumDims-1:0] flit_in_i     [Radix**NumDims],
    input sr_flit_t       [2*NumDims-1:0] flit_out_i    [Radix**NumDims],
    input sr_credit_t     [2*NumDims-1:0] credit_in_i   [Radix**NumDims],
    input sr_credit_t     [2*NumDims-1:0] credit_out_i  [Radix**NumDims],
    input logic           [2*NumDims-1:0] link_up_i     [Radix**NumDims],
    input logic           [1:0]           inject_valid_i[Radix**NumDims],
    input logic           [1:0]           inject_ready_i[Radix**NumDims],
    input sr_local_flit_t [1:0]           inject_flit_i [Radix**NumDims],
    input logic           [1:0]           eject_valid_i [Radix**NumDims],
    input logic           [1:0]           eject_ready_i [Radix**NumDims],
    input sr_local_flit_t [1:0]           eject_flit_i  [Radix**NumDims]
);

  localparam sr_cfg_t Cfg = (NumDims == 4) ? SrCfg4d : SrCfg3d;
  localparam int unsigned NumNodes = Radix ** NumDims;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int Reserved = int'(Cfg.ReservedPerVc);
  localparam int PoolSlots = int'(Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc);
  localparam int IdleLatency = 4;

  // The cut lies between x = CutLow and x = CutLow + 1
  localparam int unsigned CutLow = Radix / 2 - 1;
  localparam int unsigned CutChannels = 2 * NumNodes / Radix;

  // LINK STATE FROM THE PINS

  int out_count  [NumNodes][NumNetPorts][NumVcs];  // sender view, flits not yet credited
  bit init_vc    [NumNodes][NumNetPorts][NumVcs];
  bit init_pool  [NumNodes][NumNetPorts];
  int occupancy  [NumNodes][NumNetPorts][NumVcs];  // receiver view, flits not yet credited
  bit worm_open  [NumNodes][NumNetPorts][NumVcs];
  int worm_id    [NumNodes][NumNetPorts][NumVcs];
  bit eject_open [NumNodes][2];

  // Flits of each packet held in each router, and head arrival cycles
  int     resident   [longint];
  longint head_time[longint];

  // WINDOW ACCUMULATORS

  longint heads       [NumNodes];
  longint excess_sum  [NumNodes];
  longint excess_max  [NumNodes];
  longint credit_stall[NumNodes];
  longint inject_held [NumNodes];
  longint eject_idle  [NumNodes];
  longint pool_sum    [NumNodes];
  longint pool_samples[NumNodes];
  longint pool_max    [NumNodes];
  longint cut_flits;
  longint window_cycles;
  int     window_index;
  bit     in_window;

  function automatic longint key(int unsigned node, int unsigned id);
    return (longint'(id) << 12) | longint'(node);
  endfunction

  function automatic int unsigned flit_packet(logic head, logic [FlitDataWidth-1:0] data);
    return head ? data[HeadPayloadLsb+:IdWidth] : data[IdWidth-1:0];
  endfunction

  function automatic int unsigned coord(int unsigned node, int unsigned dim);
    return (node / (Radix ** dim)) % Radix;
  endfunction

  function automatic string node_name(int unsigned node);
    string text;
    text = "(";
    for (int d = 0; d < int'(NumDims); d++) text = {text, $sformatf("%s%0d", d > 0 ? "," : "", coord(node, d))};
    return {text, ")"};
  endfunction

  function automatic int pool_used(int counts[NumVcs]);
    int used;
    used = 0;
    for (int v = 0; v < int'(NumVcs); v++) if (counts[v] > Reserved) used += counts[v] - Reserved;
    return used;
  endfunction

  // Sender rule of the Credits section, including the pool share limit
  function automatic bit can_send(int unsigned node, int unsigned port, int unsigned vc);
    int share;
    if (!init_vc[node][port][vc]) return 0;
    if (out_count[node][port][vc] < Reserved) return 1;
    share = out_count[node][port][vc] - Reserved;
    return init_pool[node][port] && share < 2 * (PoolSlots - pool_used(out_count[node][port]));
  endfunction

  function automatic void clear_link(int unsigned node, int unsigned port);
    for (int v = 0; v < int'(NumVcs); v++) begin
      out_count[node][port][v] = 0;
      init_vc[node][port][v] = 0;
      occupancy[node][port][v] = 0;
      worm_open[node][port][v] = 0;
    end
    init_pool[node][port] = 0;
  endfunction

  function automatic void clear_window();
    for (int n = 0; n < int'(NumNodes); n++) begin
      heads[n] = 0;
      excess_sum[n] = 0;
      excess_max[n] = 0;
      credit_stall[n] = 0;
      inject_held[n] = 0;
      eject_idle[n] = 0;
      pool_sum[n] = 0;
      pool_samples[n] = 0;
      pool_max[n] = 0;
    end
    cut_flits = 0;
    window_cycles = 0;
  endfunction

  function automatic void clear_all();
    for (int n = 0; n < int'(NumNodes); n++) begin
      for (int p = 0; p < int'(NumNetPorts); p++) clear_link(n, p);
      eject_open[n] = '{0, 0};
    end
    resident.delete();
    head_time.delete();
  endfunction

  function automatic void flit_enters(int unsigned node, logic head, logic [FlitDataWidth-1:0] data);
    longint k;
    k = key(node, flit_packet(head, data));
    resident[k] = resident.exists(k) ? resident[k] + 1 : 1;
    if (head) head_time[k] = cycle_i;
  endfunction

  function automatic void flit_leaves(int unsigned node, logic head, logic [FlitDataWidth-1:0] data);
    longint k;
    k = key(node, flit_packet(head, data));
    if (resident.exists(k)) begin
      resident[k]--;
      if (resident[k] <= 0) resident.delete(k);
    end
  endfunction

  // First cycle a head is presented on an output or the eject channel
  function automatic void head_leaves(int unsigned node, logic [FlitDataWidth-1:0] data);
    longint k;
    longint excess;
    k = key(node, flit_packet(1'b1, data));
    if (!head_time.exists(k)) return;
    excess = cycle_i - head_time[k] - IdleLatency;
    if (excess < 0) excess = 0;
    head_time.delete(k);
    if (!in_window) return;
    heads[node]++;
    excess_sum[node] += excess;
    if (excess > excess_max[node]) excess_max[node] = excess;
  endfunction

  // PER-CYCLE ACCOUNTING

  bit up_seen[NumNodes][NumNetPorts];

  function automatic void sample();
    for (int n = 0; n < int'(NumNodes); n++) begin
      // Link changes clear both views of the port
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        if (up_seen[n][p] && !link_up_i[n][p]) clear_link(n, p);
        up_seen[n][p] = link_up_i[n][p];
      end

      // Arrivals and credits returned by this router
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        sr_flit_t   flit;
        sr_credit_t credit;
        if (!link_up_i[n][p]) continue;
        flit = flit_in_i[n][p];
        if (flit.valid) begin
          occupancy[n][p][flit.vc]++;
          flit_enters(n, flit.head, flit.data);
        end
        credit = credit_out_i[n][p];
        if (credit.valid && occupancy[n][p][credit.vc] > 0) occupancy[n][p][credit.vc]--;
      end
      for (int c = 0; c < 2; c++) begin
        if (inject_valid_i[n][c] && inject_ready_i[n][c])
          flit_enters(n, inject_flit_i[n][c].head, inject_flit_i[n][c].data);
        if (in_window && inject_valid_i[n][c] && !inject_ready_i[n][c] && inject_flit_i[n][c].head)
          inject_held[n]++;
      end

      // Departures and credits received by this router
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        sr_flit_t   flit;
        sr_credit_t credit;
        if (!link_up_i[n][p]) continue;
        flit = flit_out_i[n][p];
        if (flit.valid) begin
          out_count[n][p][flit.vc]++;
          if (flit.head) begin
            head_leaves(n, flit.data);
            worm_open[n][p][flit.vc] = 1;
            worm_id[n][p][flit.vc] = flit_packet(1'b1, flit.data);
          end
          if (flit.tail) worm_open[n][p][flit.vc] = 0;
          flit_leaves(n, flit.head, flit.data);
          if (in_window && p == 0 && coord(n, 0) == CutLow) cut_flits++;
          if (in_window && p == 1 && coord(n, 0) == CutLow + 1) cut_flits++;
        end
        credit = credit_in_i[n][p];
        if (credit.valid && out_count[n][p][credit.vc] > 0) out_count[n][p][credit.vc]--;
        for (int v = 0; v < int'(NumVcs); v++) if (credit.init[v]) init_vc[n][p][v] = 1;
        if (credit.init[NumVcs]) init_pool[n][p] = 1;
      end
      for (int c = 0; c < 2; c++) begin
        if (in_window && eject_open[n][c] && !eject_valid_i[n][c]) eject_idle[n]++;
        if (eject_valid_i[n][c] && eject_flit_i[n][c].head) head_leaves(n, eject_flit_i[n][c].data);
        if (eject_valid_i[n][c] && eject_ready_i[n][c]) begin
          flit_leaves(n, eject_flit_i[n][c].head, eject_flit_i[n][c].data);
          if (eject_flit_i[n][c].head) eject_open[n][c] = 1;
          if (eject_flit_i[n][c].tail) eject_open[n][c] = 0;
        end
      end
      if (!in_window) continue;

      // A worm whose next flit is resident the router and whose VC has no credit
      for (int p = 0; p < int'(NumNetPorts); p++)
        for (int v = 0; v < int'(NumVcs); v++)
          if (worm_open[n][p][v] && link_up_i[n][p] && resident.exists(key(n, worm_id[n][p][v])) &&
              !can_send(n, p, v))
            credit_stall[n]++;

      // Pool in use at each input buffer
      for (int p = 0; p < int'(NumNetPorts); p++) begin
        int used;
        if (!link_up_i[n][p]) continue;
        used = pool_used(occupancy[n][p]);
        pool_sum[n] += used;
        pool_samples[n]++;
        if (used > pool_max[n]) pool_max[n] = used;
      end
    end
    if (in_window) window_cycles++;
  endfunction

  // REPORT

  function automatic real ratio(longint num, longint den);
    return (den == 0) ? 0.0 : real'(num) / real'(den);
  endfunction

  function automatic void report(real load);
    longint total_heads;
    longint total_excess;
    longint total_stall;
    longint total_held;
    longint total_idle;
    longint total_pool;
    longint total_samples;
    longint worst_excess;
    longint worst_pool;
    int     worst_stall_node;
    worst_stall_node = 0;
    $display("stall window %0d, load %0.2f, cycles %0d to %0d", window_index, load, cycle_i - window_cycles,
             cycle_i);
    $display("stall router      heads  excess_mean  excess_max  credit_stall  inject_held  eject_idle  pool_mean  pool_max");
    total_heads = 0;
    total_excess = 0;
    total_stall = 0;
    total_held = 0;
    total_idle = 0;
    total_pool = 0;
    total_samples = 0;
    worst_excess = 0;
    worst_pool = 0;
    for (int n = 0; n < int'(NumNodes); n++) begin
      $display("stall %-10s %6d  %11.2f  %10d  %12d  %11d  %10d  %9.2f  %8d", node_name(n), heads[n],
               ratio(excess_sum[n], heads[n]), excess_max[n], credit_stall[n], inject_held[n], eject_idle[n],
               ratio(pool_sum[n], pool_samples[n]), pool_max[n]);
      total_heads += heads[n];
      total_excess += excess_sum[n];
      total_stall += credit_stall[n];
      total_held += inject_held[n];
      total_idle += eject_idle[n];
      total_pool += pool_sum[n];
      total_samples += pool_samples[n];
      if (excess_max[n] > worst_excess) worst_excess = excess_max[n];
      if (pool_max[n] > worst_pool) worst_pool = pool_max[n];
      if (credit_stall[n] > credit_stall[worst_stall_node]) worst_stall_node = n;
    end
    $display("stall summary load %0.2f: heads %0d, excess mean %0.2f max %0d, credit stall %0.1f per router (worst %s %0d), inject held %0.1f, eject idle %0.1f, pool mean %0.2f max %0d, cut x%0d|x%0d utilization %0.4f",
             load, total_heads, ratio(total_excess, total_heads), worst_excess,
             ratio(total_stall, NumNodes), node_name(worst_stall_node), credit_stall[worst_stall_node],
             ratio(total_held, NumNodes), ratio(total_idle, NumNodes), ratio(total_pool, total_samples),
             worst_pool, CutLow, CutLow + 1, ratio(cut_flits, CutChannels * window_cycles));
  endfunction

  // The uniform scenarios set the window of each load in the environment
  always @(negedge clk_i) begin
    #1;
    if (!rst_ni) begin
      clear_all();
      for (int n = 0; n < int'(NumNodes); n++) for (int p = 0; p < int'(NumNetPorts); p++) up_seen[n][p] = 0;
      in_window = 0;
    end else if (tb_mesh.env != null) begin
      if (!in_window && tb_mesh.env.window_end > tb_mesh.env.window_start &&
          cycle_i == tb_mesh.env.window_start) begin
        clear_window();
        in_window = 1;
      end
      sample();
      if (in_window && cycle_i + 1 >= tb_mesh.env.window_end) begin
        window_index++;
        report(tb_mesh.env.gen_load);
        in_window = 0;
      end
    end
  end

  initial begin
    window_index = 0;
    in_window = 0;
    clear_window();
  end

endmodule

bind tb_mesh sr_tb_stall #(
    .NumDims(NumDims),
    .Radix  (Radix)
) u_stall (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cycle_i       (cycle),
    .flit_in_i     (flit_in),
    .flit_out_i    (flit_out),
    .credit_in_i   (credit_in),
    .credit_out_i  (credit_out),
    .link_up_i     (link_up),
    .inject_valid_i(inject_valid),
    .inject_ready_i(inject_ready),
    .inject_flit_i (inject_flit),
    .eject_valid_i (eject_valid),
    .eject_ready_i (eject_ready),
    .eject_flit_i  (eject_flit)
);
