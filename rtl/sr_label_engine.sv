// Per-plane PN labels, sideband word exchange and the two banks of kept neighbor words.
module sr_label_engine
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic         [NumNetPorts-1:0] link_up_i,
    input  sr_sideband_t [NumNetPorts-1:0] sideband_i,
    output sr_sideband_t [NumNetPorts-1:0] sideband_o,

    input logic [NumNetPorts-1:0] override_i,
    input logic                   removal_i,
    input logic [NumNetPorts-1:0] toward_i,    // own output port in use, sent as the toward bit

    // Epoch control
    input sr_epoch_state_t epoch_i,
    input logic start_i,  // begin labeling epoch_i.target
    input logic run_i,  // shadow labels become active
    output logic newer_valid_o,  // a neighbor advertises a newer epoch
    output sr_epoch_t newer_epoch_o,
    output logic stable_o,  // labels of epoch_i.target are stable
    output logic run_hold_o,  // a flagged neighbor is left out, or was since the last round ended
    output logic [StabilityWidth-1:0] settled_o,
    output logic peers_clear_o,  // every live neighbor runs the active epoch, nothing toward us

    output sr_sb_word_t                        own_word_o,
    output sr_sb_word_t [NumNetPorts-1:0]      neighbor_word_o,
    output logic        [  NumNetPorts:0]      port_up_o,
    output logic        [ MaxSubnets-1:0][1:0] label_o
);

  localparam int unsigned NumDims = Cfg.NumDims;
  localparam int unsigned NumSubnets = 2 * (NumDims - 1);
  localparam int unsigned LastPlane = NumDims - 2;
  localparam int unsigned LastLd = plane_ld_dim(NumDims, 2'(LastPlane));
  localparam int unsigned RefreshWidth = $clog2(Cfg.RefreshPeriod);
  localparam logic [RefreshWidth-1:0] RefreshLast = RefreshWidth'(Cfg.RefreshPeriod - 1);
  localparam int unsigned FlushWidth = 2;

  typedef logic [StabilityWidth-1:0] count_t;
  typedef logic [MaxSubnets-1:0][1:0] labels_t;
  typedef logic [MaxSubnets-1:0][3:0] usable_t;

  // Serial comparison of 4-bit epochs, a is newer than b
  function automatic logic epoch_newer(sr_epoch_t a, sr_epoch_t b);
    sr_epoch_t distance;
    distance = a - b;
    return (distance != '0) && !distance[EpochWidth-1];
  endfunction

  // Serial comparison with half the ring broken by the top bit, so exactly one of two
  // distinct epochs beats the other
  function automatic logic epoch_beats(sr_epoch_t a, sr_epoch_t b);
    sr_epoch_t distance;
    distance = a - b;
    return epoch_newer(
        a, b
    ) || ((distance == sr_epoch_t'(1 << (EpochWidth - 1))) && a[EpochWidth-1]);
  endfunction

  // The controller starts an epoch as soon as it holds one, so the first start marks it
  logic held_q;
  logic epoch_valid;
  logic labeling;  // router holds an epoch and is outside idle

  // Balanced minimum over the ports, so the compare depth grows with the log of the ports
  function automatic count_t min_tree(count_t [NumNetPorts-1:0] values);
    count_t level[NumNetPorts];
    for (int unsigned i = 0; i < NumNetPorts; i++) level[i] = values[i];
    for (int unsigned span = 1; span < NumNetPorts; span = span * 2) begin
      for (int unsigned i = 0; i + span < NumNetPorts; i = i + 2 * span) begin
        if (level[i+span] < level[i]) level[i] = level[i+span];
      end
    end
    return level[0];
  endfunction

  function automatic logic [EpochWidth:0] key_max_tree(
      logic [NumNetPorts-1:0][EpochWidth:0] values);
    logic [EpochWidth:0] level[NumNetPorts];
    for (int unsigned i = 0; i < NumNetPorts; i++) level[i] = values[i];
    for (int unsigned span = 1; span < NumNetPorts; span = span * 2) begin
      for (int unsigned i = 0; i + span < NumNetPorts; i = i + 2 * span) begin
        if (level[i+span] > level[i]) level[i] = level[i+span];
      end
    end
    return level[0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else if (start_i) held_q <= 1'b1;
  end

  assign epoch_valid = held_q || start_i;
  assign labeling = epoch_valid && (epoch_i.phase != EpochIdle);

  // STRAPS

  count_t                   diameter_d;
  count_t                   diameter_q;
  logic   [NumNetPorts-1:0] exists_d;
  logic   [NumNetPorts-1:0] exists_q;  // a neighbor lies inside the mesh on this port
  logic   [            1:0] face_d;
  logic   [            1:0] face_q;  // last plane's ld+ and ld- neighbors lie on the ld face

  for (genvar d = 0; d < NumDims; d++) begin : g_exists
    assign exists_d[2*d]   = node_i[d] < extent_i[d];
    assign exists_d[2*d+1] = node_i[d] != '0;
  end

  assign diameter_d = count_t'(diameter(NumDims, extent_i));

  assign face_d[0] = ({1'b0, node_i[LastLd]} + 1'b1) == {1'b0, extent_i[LastLd]};
  assign face_d[1] = node_i[LastLd] == CoordWidth'(1);

  // The w coordinate is unused in the 3D build
  logic unused_node;
  assign unused_node = ^node_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diameter_q <= '0;
      exists_q   <= '0;
      face_q     <= '0;
    end else begin
      diameter_q <= diameter_d;
      exists_q   <= exists_d;
      face_q     <= face_d;
    end
  end

  // RECEIVE

  // A word is taken only while the link is up, and the last one is dropped when it goes down
  sr_sb_word_t [NumNetPorts-1:0] rx_word_q;
  logic        [NumNetPorts-1:0] rx_new_q;
  logic        [NumNetPorts-1:0] known_q;
  logic        [NumNetPorts-1:0] link_up_q;
  logic        [NumNetPorts-1:0] link_change;

  sr_sb_word_t [NumNetPorts-1:0] rx_word_d;
  logic        [NumNetPorts-1:0] known_d;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_rx
    always_comb begin
      rx_word_d[n] = rx_word_q[n];
      known_d[n]   = known_q[n];
      if (!link_up_i[n]) begin
        rx_word_d[n] = '0;
        known_d[n]   = 1'b0;
      end else if (sideband_i[n].valid) begin
        rx_word_d[n] = sideband_i[n].word;
        known_d[n]   = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_word_q[n] <= '0;
        rx_new_q[n]  <= 1'b0;
        known_q[n]   <= 1'b0;
      end else begin
        rx_word_q[n] <= rx_word_d[n];
        rx_new_q[n]  <= link_up_i[n] && sideband_i[n].valid;
        known_q[n]   <= known_d[n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= '0;
    else link_up_q <= link_up_i;
  end

  assign link_change = link_up_i ^ link_up_q;

  // NEWER EPOCH

  // A router without an epoch, or alone, takes any word. The choice is registered, so the
  // controller compares the epoch with its own state again before it starts one.
  logic [NumNetPorts-1:0] rx_newer;
  logic [NumNetPorts-1:0] rx_far;  // beats target but lies eight or more after active
  logic [NumNetPorts-1:0] rx_behind;  // flagged word that the target beats
  logic [NumNetPorts-1:0] rx_eight;  // far word eight after target, target + 1 can be started
  logic [NumNetPorts-1:0][EpochWidth:0] newer_key;  // valid bit over the distance from active
  logic [EpochWidth:0] newer_max;
  logic newer_any;
  sr_epoch_t newer_pick;
  logic newer_valid_q;
  sr_epoch_t newer_epoch_q;
  logic offered_q;  // newer_valid_o in the last cycle
  logic alone_q;  // every link was down since the epoch was last adopted
  logic relabel_q;  // a word of the active epoch differs from the one the epoch ran with
  logic [NumNetPorts-1:0] active_differs;  // in idle, against the word the epoch ran with

  // Candidates lie within seven epochs after active, so the newest has the largest distance.
  // A far word or a relabel in idle offers active + 1, and loses to any newer word. Outside
  // idle a far word exactly eight after target is not newer than target, so it offers
  // target + 1 instead.
  sr_epoch_t target_ahead;  // target minus active
  logic      step_room;  // target + 1 is still within seven of active

  assign target_ahead = epoch_i.target - epoch_i.active;
  assign step_room = target_ahead != sr_epoch_t'(7);

  always_comb begin
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      sr_epoch_t ahead;
      sr_epoch_t past_target;
      ahead = rx_word_q[n].epoch - epoch_i.active;
      past_target = rx_word_q[n].epoch - epoch_i.target;
      rx_newer[n] = known_q[n] &&
          (!epoch_valid || alone_q || (epoch_newer(rx_word_q[n].epoch, epoch_i.target) &&
                                       epoch_newer(rx_word_q[n].epoch, epoch_i.active)));
      rx_far[n] = known_q[n] && epoch_valid && !alone_q && ahead[EpochWidth-1] &&
          epoch_beats(rx_word_q[n].epoch, epoch_i.target);
      rx_behind[n] = known_q[n] && labeling && !alone_q && rx_word_q[n].behind &&
          epoch_beats(epoch_i.target, rx_word_q[n].epoch);
      rx_eight[n] = rx_far[n] && labeling && step_room &&
          (past_target == sr_epoch_t'(1 << (EpochWidth - 1)));
      if (rx_newer[n]) newer_key[n] = {1'b1, ahead};
      else if ((rx_far[n] || relabel_q) && !labeling) newer_key[n] = {1'b1, sr_epoch_t'(1)};
      else if (rx_eight[n]) newer_key[n] = {1'b1, target_ahead + 1'b1};
      else newer_key[n] = '0;
    end
  end

  always_comb begin
    newer_max  = key_max_tree(newer_key);
    newer_any  = newer_max[EpochWidth];
    newer_pick = newer_max[EpochWidth-1:0] + epoch_i.active;
  end

  // The controller adopts the offered word while alone, and that start ends the mark
  logic alone_d;

  assign alone_d = (epoch_valid && (link_up_q == '0)) || (alone_q && !(start_i && offered_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_valid_q <= 1'b0;
      newer_epoch_q <= '0;
      offered_q     <= 1'b0;
      alone_q       <= 1'b0;
      relabel_q     <= 1'b0;
    end else begin
      newer_valid_q <= newer_any && !start_i;
      newer_epoch_q <= newer_pick;
      offered_q     <= newer_valid_q;
      alone_q       <= alone_d;
      relabel_q     <= !start_i && (relabel_q || (|active_differs));
    end
  end

  // EPOCH TABLES

  // The far and flagged tests of the last words are kept for every epoch value, built from
  // the next state of the words, so the run hold and the behind flag of the own word only
  // index a table by the epoch state instead of comparing after it arrives.
  localparam int unsigned NumEpochs = 1 << EpochWidth;

  typedef logic [NumEpochs-1:0] epoch_set_t;

  epoch_set_t                   behind_set_d;
  epoch_set_t                   behind_set_q;  // targets under which a port is flagged behind
  epoch_set_t [NumNetPorts-1:0] far_active_d;
  epoch_set_t [NumNetPorts-1:0] far_active_q;  // actives the last word lies eight or more after
  epoch_set_t [NumNetPorts-1:0] far_target_d;
  epoch_set_t [NumNetPorts-1:0] far_target_q;  // targets the last word beats
  logic       [NumNetPorts-1:0] far_fast;
  logic                         far_any;

  always_comb begin
    behind_set_d = '0;
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      for (int unsigned e = 0; e < NumEpochs; e++) begin
        sr_epoch_t ahead;
        ahead = rx_word_d[n].epoch - sr_epoch_t'(e);
        far_active_d[n][e] = known_d[n] && !alone_d && ahead[EpochWidth-1];
        far_target_d[n][e] = epoch_beats(rx_word_d[n].epoch, sr_epoch_t'(e));
        if (known_d[n] && !alone_d && rx_word_d[n].behind &&
            epoch_beats(sr_epoch_t'(e), rx_word_d[n].epoch))
          behind_set_d[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_set_q <= '0;
      far_active_q <= '0;
      far_target_q <= '0;
    end else begin
      behind_set_q <= behind_set_d;
      far_active_q <= far_active_d;
      far_target_q <= far_target_d;
    end
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_far_fast
    assign far_fast[n] = far_active_q[n][epoch_i.active] && far_target_q[n][epoch_i.target];
  end

  assign far_any = epoch_valid && (|far_fast);

  assign newer_valid_o = newer_valid_q;
  assign newer_epoch_o = newer_epoch_q;

  // WORD BANKS

  // Two banks of kept words, each entry tagged by the epoch inside the word. The active bank
  // flips on run, and run_i arrives with the new state, so the flip is applied in that cycle.
  sr_sb_word_t [1:0][NumNetPorts-1:0] bank_word_q;
  logic        [1:0][NumNetPorts-1:0] bank_valid_q;
  logic        [1:0][NumNetPorts-1:0] bank_stable_q;  // kept word shows stable labels
  logic        [1:0][NumNetPorts-1:0] bank_near_q;  // kept count is diameter - 1 or more
  logic                               active_bank_q;
  logic                               active_bank;
  logic                               target_bank;

  assign active_bank = active_bank_q ^ run_i;
  assign target_bank = ~active_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_bank_q <= 1'b0;
    else active_bank_q <= active_bank;
  end

  logic [NumNetPorts-1:0] target_match;
  logic [NumNetPorts-1:0] rx_stable;  // last word received shows stable labels
  logic [NumNetPorts-1:0] rx_near;  // last count received is diameter - 1 or more
  logic [NumNetPorts-1:0] target_hit;
  logic [NumNetPorts-1:0] active_hit;
  logic [NumNetPorts-1:0] word_differs;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_match
    logic    kept_valid;
    labels_t kept_label;
    logic    kept_removal;
    logic    [3:0] kept_hd;
    logic    [3:0] rx_hd;

    assign target_match[n] = rx_word_q[n].epoch == epoch_i.target;
    assign rx_stable[n] = rx_word_q[n].stability == diameter_q;
    assign rx_near[n] = ({1'b0, rx_word_q[n].stability} + 1'b1) >= {1'b0, diameter_q};
    assign target_hit[n] = rx_new_q[n] && labeling && target_match[n];
    assign active_hit[n]   = rx_new_q[n] && epoch_valid && !target_hit[n] &&
        (rx_word_q[n].epoch == epoch_i.active);

    // A missing entry counts as safe and not removed
    assign kept_valid = bank_valid_q[target_bank][n];
    assign kept_label = kept_valid ? bank_word_q[target_bank][n].label : '0;
    assign kept_removal = kept_valid && bank_word_q[target_bank][n].removal;

    // The last plane's hd bits feed the dead-end term, and a missing entry ends no path
    assign rx_hd = {
      rx_word_q[n].usable[2*LastPlane+1][UsableHdMinus:UsableHdPlus],
      rx_word_q[n].usable[2*LastPlane][UsableHdMinus:UsableHdPlus]
    };
    assign kept_hd = kept_valid ?
        {bank_word_q[target_bank][n].usable[2*LastPlane+1][UsableHdMinus:UsableHdPlus],
         bank_word_q[target_bank][n].usable[2*LastPlane][UsableHdMinus:UsableHdPlus]} : '1;

    assign word_differs[n] = target_hit[n] &&
        ((rx_word_q[n].label != kept_label) || (rx_word_q[n].removal != kept_removal) ||
         (rx_hd != kept_hd));

    // A port left out of the run, far or not yet heard, ran as safe
    logic    run_valid;
    labels_t run_label;
    logic    run_removal;
    logic    [3:0] run_hd;

    assign run_valid = bank_valid_q[active_bank][n];
    assign run_label = run_valid ? bank_word_q[active_bank][n].label : '0;
    assign run_removal = run_valid && bank_word_q[active_bank][n].removal;
    assign run_hd = run_valid ?
        {bank_word_q[active_bank][n].usable[2*LastPlane+1][UsableHdMinus:UsableHdPlus],
         bank_word_q[active_bank][n].usable[2*LastPlane][UsableHdMinus:UsableHdPlus]} : '1;

    assign active_differs[n] = active_hit[n] && (epoch_i.phase == EpochIdle) &&
        ((rx_word_q[n].label != run_label) || (rx_word_q[n].removal != run_removal) ||
         (rx_hd != run_hd));
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar n = 0; n < NumNetPorts; n++) begin : g_entry
      logic is_target;
      assign is_target = target_bank == 1'(b);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_valid_q[b][n]  <= 1'b0;
          bank_stable_q[b][n] <= 1'b0;
          bank_near_q[b][n]   <= 1'b0;
          bank_word_q[b][n]   <= '0;
        end else if (link_change[n]) begin
          bank_valid_q[b][n] <= 1'b0;
        end else if (start_i && is_target) begin
          // The last word of the new epoch seeds the cleared bank, but is not fresh
          bank_valid_q[b][n]  <= known_q[n] && target_match[n];
          bank_stable_q[b][n] <= rx_stable[n];
          bank_near_q[b][n]   <= rx_near[n];
          bank_word_q[b][n]   <= rx_word_q[n];
        end else if (start_i && (bank_word_q[b][n].epoch == epoch_i.target)) begin
          // An adopted epoch can equal the active one, and only the target bank keeps it
          bank_valid_q[b][n] <= 1'b0;
        end else if (is_target ? target_hit[n] : active_hit[n]) begin
          bank_valid_q[b][n]  <= 1'b1;
          bank_stable_q[b][n] <= rx_stable[n];
          bank_near_q[b][n]   <= rx_near[n];
          bank_word_q[b][n]   <= rx_word_q[n];
        end
      end
    end
  end

  logic [NumNetPorts-1:0] arrive_q;
  logic                   differs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q  <= '0;
      differs_q <= 1'b0;
    end else begin
      arrive_q  <= start_i ? '0 : target_hit;
      differs_q <= !start_i && (|word_differs);
    end
  end

  // OWN REMOVAL FLAG

  // The flag belongs to the epoch it was sampled for, so an epoch already run never sees it
  logic removal_target_q;
  logic removal_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      removal_target_q <= 1'b0;
      removal_active_q <= 1'b0;
    end else begin
      if (start_i) removal_target_q <= removal_i;
      if (run_i) removal_active_q <= removal_target_q;
    end
  end

  // SHADOW LABELS, ONE STEP PER CYCLE

  sr_sb_word_t [NumNetPorts-1:0]                 target_word;
  logic        [NumNetPorts-1:0]                 target_valid;
  logic        [NumNetPorts-1:0]                 faulty;
  logic        [NumNetPorts-1:0]                 flagged;  // flagged, no kept word of the target
  logic        [NumNetPorts-1:0][MaxSubnets-1:0] bad;  // faulty or not safe in the subnetwork
  sr_sb_word_t [NumNetPorts-1:0]                 mask_word;  // word read by masks and dead end
  logic        [NumNetPorts-1:0]                 mask_valid;
  logic        [NumNetPorts-1:0][MaxSubnets-1:0] blocked;  // no hop in the subnetwork's masks
  logic        [NumNetPorts-1:0]                 look_valid_q;
  sr_sb_word_t [NumNetPorts-1:0]                 look_word_q;
  labels_t                                       label_d;
  usable_t                                       usable_d;
  logic        [NumNetPorts-1:0]                 alive_d;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_bad
    assign target_word[n] = bank_word_q[target_bank][n];
    assign target_valid[n] = bank_valid_q[target_bank][n];
    assign flagged[n] = exists_q[n] && !target_valid[n] && rx_behind[n];

    // Without a kept word of the target the removal flag comes from the last word of any
    // epoch, so a node being removed is dead here once one of its words has arrived
    assign faulty[n] = exists_q[n] &&
        (!link_up_q[n] || override_i[n] ||
         (target_valid[n] ? target_word[n].removal : rx_word_q[n].removal));

    // A flagged port counts as safe in the labels, which form from scratch, but its masks
    // follow its lookahead word, the word this router routes into it with
    assign mask_valid[n] = target_valid[n] || (flagged[n] && look_valid_q[n]);
    assign mask_word[n] = target_valid[n] ? target_word[n] : look_word_q[n];

    for (genvar s = 0; s < MaxSubnets; s++) begin : g_subnet
      assign bad[n][s] = faulty[n] ||
          (exists_q[n] && target_valid[n] && (target_word[n].label[s] != LabelSafe));
      assign blocked[n][s] = faulty[n] ||
          (exists_q[n] && mask_valid[n] && (mask_word[n].label[s] != LabelSafe)) ||
          (flagged[n] && !look_valid_q[n]);
    end
  end

  always_comb begin
    label_d  = '0;
    usable_d = '0;
    alive_d  = exists_q & ~faulty;
    for (int unsigned s = 0; s < NumSubnets; s++) begin
      int unsigned ld_plus;
      int unsigned ld_minus;
      int unsigned hd_plus;
      int unsigned hd_minus;
      int unsigned hd_net;
      ld_plus  = 2 * plane_ld_dim(NumDims, 2'(s / 2));
      ld_minus = ld_plus + 1;
      hd_plus  = 2 * plane_hd_dim(NumDims, 2'(s / 2));
      hd_minus = hd_plus + 1;
      hd_net   = (s % 2 == 0) ? hd_plus : hd_minus;

      if (removal_target_q) label_d[s] = LabelFaulty;
      else if (bad[hd_net][s] && (bad[ld_plus][s] || bad[ld_minus][s])) label_d[s] = LabelUnsafe;
      else label_d[s] = LabelSafe;

      usable_d[s][UsableLdPlus]  = exists_q[ld_plus] && !blocked[ld_plus][s];
      usable_d[s][UsableLdMinus] = exists_q[ld_minus] && !blocked[ld_minus][s];
      usable_d[s][UsableHdPlus]  = exists_q[hd_plus] && !blocked[hd_plus][s];
      usable_d[s][UsableHdMinus] = exists_q[hd_minus] && !blocked[hd_minus][s];

      // Dead-end term, a face neighbor whose own hd hop is not usable can only send a packet
      // back, so the ld hop to it is not offered
      if (s / 2 == LastPlane) begin
        logic [1:0] hd_bit;
        hd_bit = (s % 2 == 0) ? 2'(UsableHdPlus) : 2'(UsableHdMinus);
        if (face_q[0] && exists_q[hd_net] && mask_valid[ld_plus] &&
            !mask_word[ld_plus].usable[s][hd_bit])
          usable_d[s][UsableLdPlus] = 1'b0;
        if (face_q[1] && exists_q[hd_net] && mask_valid[ld_minus] &&
            !mask_word[ld_minus].usable[s][hd_bit])
          usable_d[s][UsableLdMinus] = 1'b0;
      end
    end
  end

  // Lowest stability count among live neighbors, all ones when none is live
  count_t [NumNetPorts-1:0] peer_count;
  count_t                   peer_min_d;

  always_comb begin
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      if (!link_up_q[n] || rx_far[n] || rx_behind[n]) peer_count[n] = '1;
      else if (target_valid[n]) peer_count[n] = target_word[n].stability;
      else peer_count[n] = '0;
    end
    peer_min_d = min_tree(peer_count);
  end

  labels_t                   label_next_q;
  usable_t                   usable_next_q;
  logic    [NumNetPorts-1:0] alive_next_q;
  logic                      changed_q;
  logic    [NumNetPorts-1:0] arrive_next_q;
  count_t                    peer_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      label_next_q  <= '0;
      usable_next_q <= '0;
      alive_next_q  <= '0;
      changed_q     <= 1'b0;
      arrive_next_q <= '0;
      peer_min_q    <= '0;
    end else begin
      label_next_q  <= label_d;
      usable_next_q <= usable_d;
      alive_next_q  <= alive_d;
      // A neighbor that turns faulty or alive again, its removal flag taken from a last word of
      // another epoch included, changes the masks and so restarts the count
      changed_q     <= !start_i && (differs_q || (label_d != label_next_q) ||
                                    (alive_d != alive_next_q));
      arrive_next_q <= start_i ? '0 : arrive_q;
      peer_min_q    <= peer_min_d;
    end
  end

  // ROUNDS AND STABILITY

  // Labels and count are written together, so a word never pairs new labels with an old count
  count_t                     count_q;
  logic    [ NumNetPorts-1:0] fresh_q;
  logic    [ NumNetPorts-1:0] fresh_all;
  logic                       round_done;
  logic    [StabilityWidth:0] count_step;
  logic    [StabilityWidth:0] count_cap;
  count_t                     count_next;
  labels_t                    shadow_label_q;
  usable_t                    shadow_usable_q;
  logic    [ NumNetPorts-1:0] shadow_alive_q;

  assign fresh_all  = fresh_q | arrive_next_q;
  // A far neighbor waits outside the rounds until this router catches up, and a flagged one
  // until it can follow
  assign round_done = &(fresh_all | ~link_up_q | rx_far | rx_behind);
  assign count_step = (count_q < diameter_q) ? {1'b0, count_q} + 1'b1 : {1'b0, diameter_q};
  assign count_cap  = {1'b0, peer_min_q} + 1'b1;
  assign count_next = (count_cap < count_step) ? count_t'(count_cap) : count_t'(count_step);

  // The stable test is registered with the count, so stable_o waits only on the phase
  count_t count_d;
  logic   at_diameter_q;  // count_q equals diameter_q

  always_comb begin
    count_d = count_q;
    if (start_i || !labeling || changed_q) count_d = '0;
    else if (round_done) count_d = count_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      at_diameter_q   <= 1'b1;
      fresh_q         <= '0;
      shadow_label_q  <= '0;
      shadow_usable_q <= '0;
      shadow_alive_q  <= '0;
    end else begin
      shadow_label_q  <= label_next_q;
      shadow_usable_q <= usable_next_q;
      shadow_alive_q  <= alive_next_q;
      count_q         <= count_d;
      at_diameter_q   <= count_d == diameter_d;
      if (start_i || !labeling || changed_q || round_done) fresh_q <= '0;
      else fresh_q <= fresh_all;
    end
  end

  // No run while a flagged neighbor is left out, or before a round has counted it again, so
  // every epoch is run with the words of every live neighbor that is not far
  logic behind_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) behind_seen_q <= 1'b0;
    else behind_seen_q <= (|rx_behind) || (behind_seen_q && !round_done && labeling);
  end

  assign stable_o   = labeling && !start_i && at_diameter_q;
  assign run_hold_o = behind_seen_q || (labeling && behind_set_q[epoch_i.target]);

  // ACTIVE LABELS

  labels_t                   active_label_q;
  usable_t                   active_usable_q;
  logic    [NumNetPorts-1:0] active_alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_label_q  <= '0;
      active_usable_q <= '0;
      active_alive_q  <= '0;
    end else if (run_i) begin
      active_label_q  <= shadow_label_q;
      active_usable_q <= shadow_usable_q;
      active_alive_q  <= shadow_alive_q;
    end
  end

  assign label_o = run_i ? shadow_label_q : active_label_q;

  // SETTLED COUNT

  count_t settled_min_d;
  logic   peers_clear_d;
  count_t settled_q;
  logic   peers_clear_q;
  logic   idle;

  assign idle = epoch_valid && (epoch_i.phase == EpochIdle);

  always_comb begin
    count_t [NumNetPorts-1:0] peer_settled;
    peers_clear_d = 1'b1;
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      if (!link_up_q[n]) peer_settled[n] = '1;
      else if (known_q[n] && (rx_word_q[n].epoch == epoch_i.active))
        peer_settled[n] = rx_word_q[n].settled;
      else peer_settled[n] = '0;
      if (peer_settled[n] == '0) peers_clear_d = 1'b0;
      if (link_up_q[n] && rx_word_q[n].toward) peers_clear_d = 1'b0;
    end
    settled_min_d = min_tree(peer_settled);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
      peers_clear_q <= 1'b0;
    end else begin
      if (!idle) settled_q <= '0;
      else if (settled_min_d >= diameter_q) settled_q <= diameter_q + 1'b1;
      else settled_q <= settled_min_d + 1'b1;
      peers_clear_q <= idle && peers_clear_d;
    end
  end

  assign settled_o = settled_q;
  assign peers_clear_o = peers_clear_q;

  // OWN WORDS

  // Ports whose link is down are masked at once in every word the router uses or sends
  usable_t     live_usable;
  sr_sb_word_t shadow_word;
  sr_sb_word_t active_word;
  logic        route_shadow;

  always_comb begin
    live_usable = '0;
    for (int unsigned s = 0; s < NumSubnets; s++) begin
      int unsigned ld_plus;
      int unsigned hd_plus;
      ld_plus = 2 * plane_ld_dim(NumDims, 2'(s / 2));
      hd_plus = 2 * plane_hd_dim(NumDims, 2'(s / 2));
      live_usable[s][UsableLdPlus] = link_up_i[ld_plus];
      live_usable[s][UsableLdMinus] = link_up_i[ld_plus+1];
      live_usable[s][UsableHdPlus] = link_up_i[hd_plus];
      live_usable[s][UsableHdMinus] = link_up_i[hd_plus+1];
    end
  end

  always_comb begin
    shadow_word = '0;
    shadow_word.epoch = epoch_i.target;
    shadow_word.label = shadow_label_q;
    shadow_word.usable = shadow_usable_q & live_usable;
    shadow_word.alive[NumNetPorts-1:0] = shadow_alive_q & link_up_i;
    shadow_word.stability = count_q;
    shadow_word.removal = removal_target_q;
    shadow_word.behind = labeling && far_any;

    active_word = '0;
    active_word.epoch = epoch_i.active;
    active_word.label = active_label_q;
    active_word.usable = active_usable_q & live_usable;
    active_word.alive[NumNetPorts-1:0] = active_alive_q & link_up_i;
    active_word.stability = diameter_q;
    active_word.removal = removal_active_q;
    active_word.settled = settled_q;
  end

  assign route_shadow = (labeling && (epoch_i.route == epoch_i.target)) || run_i;
  assign own_word_o   = route_shadow ? shadow_word : active_word;

  // LOOKAHEAD WORDS

  // A neighbor that has just started an epoch shows optimistic labels, so routes are made
  // only from final labels: a stable count, or in draining a count of the diameter minus
  // one. A neighbor whose labels change shows a lower count, so its fresh words are not
  // taken. The last such word stays in use until the link falls, because an input VC cuts
  // a worm whose port leaves use. A stable word is taken whatever its epoch, because a head
  // routed from it carries that epoch, which is one of the neighbor's own.
  logic                          draining;
  logic        [NumNetPorts-1:0] route_final;  // kept word of the route epoch qualifies
  sr_sb_word_t [NumNetPorts-1:0] route_word;

  // A start always enters labeling, so start_i is left out of the draining test
  assign draining = held_q && (epoch_i.phase == EpochDraining);

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_route_word
    logic        [1:0] final_hit;
    logic        [1:0] kept_final;  // kept word qualifies once its epoch is the route epoch
    logic        [1:0] route_match;  // kept word has the route epoch
    logic              same_epoch;  // both kept words have one epoch
    sr_sb_word_t       look_held;
    sr_sb_word_t [1:0] pick;  // word shown when that bank has the route epoch

    // A stable count is also a near one
    for (genvar b = 0; b < 2; b++) begin : g_hit
      assign kept_final[b] = bank_valid_q[b][n] &&
          (draining ? bank_near_q[b][n] : bank_stable_q[b][n]);
      assign route_match[b] = bank_word_q[b][n].epoch == epoch_i.route;
      assign final_hit[b] = kept_final[b] && route_match[b];
    end

    assign route_final[n] = |final_hit;
    assign route_word[n] = final_hit[0] ? bank_word_q[0][n] : bank_word_q[1][n];

    // The words are picked for each bank before the epoch compare, so the compare only
    // selects among them at the end. Bank 1 matches along with bank 0 exactly when both
    // hold one epoch.
    assign same_epoch = bank_word_q[0][n].epoch == bank_word_q[1][n].epoch;
    assign look_held = look_valid_q[n] ? look_word_q[n] : '0;

    always_comb begin
      if (kept_final[0]) pick[0] = bank_word_q[0][n];
      else if (kept_final[1] && same_epoch) pick[0] = bank_word_q[1][n];
      else pick[0] = look_held;
      pick[1] = kept_final[1] ? bank_word_q[1][n] : look_held;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        look_valid_q[n] <= 1'b0;
        look_word_q[n]  <= '0;
      end else if (!link_up_i[n]) begin
        look_valid_q[n] <= 1'b0;
      end else if (route_final[n]) begin
        look_valid_q[n] <= 1'b1;
        look_word_q[n]  <= route_word[n];
      end else if (rx_new_q[n] && rx_stable[n]) begin
        look_valid_q[n] <= 1'b1;
        look_word_q[n]  <= rx_word_q[n];
      end
    end

    always_comb begin
      if (route_match[0]) neighbor_word_o[n] = pick[0];
      else if (route_match[1]) neighbor_word_o[n] = pick[1];
      else neighbor_word_o[n] = look_held;
      if (!link_up_i[n]) neighbor_word_o[n] = '0;
    end
  end

  assign port_up_o = {link_up_i & (route_final | look_valid_q), 1'b1};

  // TRANSMIT

  // Sends pause for the cycles in which a new epoch's labels are still being refilled
  logic        [RefreshWidth-1:0] refresh_q;
  logic                           refresh_due;
  logic        [  FlushWidth-1:0] flush_q;
  logic                           sendable;
  sr_sb_word_t                    advert;
  sr_sb_word_t                    advert_q;
  logic                           advert_changed;
  logic        [ NumNetPorts-1:0] owed_q;  // a refresh or a link rise not yet served
  logic        [ NumNetPorts-1:0] toward_sent_q;  // toward bit of the last word sent on the port
  logic        [ NumNetPorts-1:0] toward_moved;
  logic        [ NumNetPorts-1:0] wants;  // neighbor labels this epoch and needs fresh words
  logic        [ NumNetPorts-1:0] send;

  assign refresh_due    = refresh_q == RefreshLast;
  assign sendable       = epoch_valid && !start_i && (flush_q == '0);
  assign advert         = (labeling || run_i) ? shadow_word : active_word;
  assign advert_changed = advert != advert_q;

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_wants
    assign wants[n] = known_q[n] && (rx_word_q[n].epoch == advert.epoch) &&
        (rx_word_q[n].stability < diameter_q);
  end

  // A fall of toward must reach the neighbor, because only a word with it clear ends a removal
  assign toward_moved = toward_i ^ toward_sent_q;

  assign send = link_up_i & {NumNetPorts{sendable}} &
      (owed_q | wants | toward_moved | {NumNetPorts{advert_changed | refresh_due}} |
       (link_up_i & ~link_up_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_q <= '0;
      flush_q   <= '0;
      advert_q  <= '0;
      owed_q    <= '0;
    end else begin
      refresh_q <= refresh_due ? '0 : refresh_q + 1'b1;
      if (start_i) flush_q <= FlushWidth'(2);
      else if (flush_q != '0) flush_q <= flush_q - 1'b1;
      if (sendable) advert_q <= advert;
      owed_q <= link_up_i & ~send &
          (owed_q | {NumNetPorts{refresh_due}} | (link_up_i & ~link_up_q));
    end
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_tx
    sr_sb_word_t port_word;

    always_comb begin
      port_word        = advert;
      port_word.toward = toward_i[n];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sideband_o[n]    <= '0;
        toward_sent_q[n] <= 1'b0;
      end else begin
        sideband_o[n].valid <= send[n];
        if (send[n]) begin
          sideband_o[n].word <= port_word;
          toward_sent_q[n]   <= toward_i[n];
        end
      end
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned GapWidth = RefreshWidth + 2;

  logic [NumNetPorts-1:0][GapWidth-1:0] gap_q;  // sendable cycles since the last word on a live link
  logic [NumNetPorts-1:0] removed_run;  // removed in the active epoch and still now

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_assert
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_q[n] <= '0;
      end else if (!link_up_i[n] || send[n]) begin
        gap_q[n] <= '0;
      end else if (sendable) begin
        gap_q[n] <= gap_q[n] + 1'b1;
      end
    end

    SendOnLiveLink :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sideband_o[n].valid |-> $past(
        link_up_i[n]
    ));

    RefreshKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gap_q[n] < GapWidth'(Cfg.RefreshPeriod));

    ReservedZero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sideband_o[n].word.reserved == '0);

    // The flag goes out only from outside idle and with a far word on a live port
    BehindFromFar :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sideband_o[n].valid && sideband_o[n].word.behind |-> $past(
        labeling && (|rx_far)
    ));

    TowardOfBuildCycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sideband_o[n].valid |-> sideband_o[n].word.toward == $past(
        toward_i[n]
    ));

    // Once the neighbor is removed in the active epoch no output VC toward it is allocated,
    // so a clear toward bit stays clear while the link is up
    assign removed_run[n] = bank_valid_q[active_bank][n] && bank_word_q[active_bank][n].removal &&
        rx_word_q[n].removal;

    TowardStaysClear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        epoch_valid && link_up_i[n] && removed_run[n] && !toward_i[n] |=>
        !toward_i[n] || !link_up_i[n]);

    NoWordWithoutEpoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) send[n] |-> epoch_valid);

    DeadPortMasked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !link_up_i[n] |-> (neighbor_word_o[n] == '0) && !port_up_o[n+1]);

    // A port leaves use only with its link
    PortStaysInUse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_up_o[n+1] && link_up_i[n] |=> !link_up_i[n] || port_up_o[n+1]);

    for (genvar b = 0; b < 2; b++) begin : g_stable_flag
      BankStableFlag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_valid_q[b][n] |->
          bank_stable_q[b][n] == (bank_word_q[b][n].stability == diameter_q));

      BankNearFlag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_valid_q[b][n] |-> bank_near_q[b][n] ==
          (({1'b0, bank_word_q[b][n].stability} + 1'b1) >= {1'b0, diameter_q}));
    end

    OneBankPerEpoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(bank_valid_q[0][n] && bank_valid_q[1][n] &&
          (bank_word_q[0][n].epoch == bank_word_q[1][n].epoch)));

    // One cycle after a start every kept target entry belongs to the target epoch
    TargetBankTagged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        labeling && !start_i && target_valid[n] |-> target_word[n].epoch == epoch_i.target);
  end

  LocalPortUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_up_o[0]);

  CountBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= diameter_q);

  AtDiameterKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      at_diameter_q == (count_q == diameter_q));

  // The epoch tables give the same answers as the direct tests of the last words
  BehindSetKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (labeling && behind_set_q[epoch_i.target]) == (|rx_behind));

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_far_kept
    FarTableKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (epoch_valid && far_fast[n]) == rx_far[n]);
  end

  CountClearedOnStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> count_q == '0);

  SettledBounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q <= diameter_q + 1'b1);

  SettledOnlyInIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle |=> settled_q == '0);

  NewerIsNewer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) newer_valid_o && epoch_valid && $past(
      epoch_valid
  ) && !$past(
      start_i
  ) && !$past(
      alone_q
  ) && $stable(
      epoch_i.target
  ) && $stable(
      epoch_i.active
  ) |-> epoch_newer(
      newer_epoch_o, epoch_i.target
  ) && epoch_newer(
      newer_epoch_o, epoch_i.active
  ));

  // The offered epoch is the newest of the candidates
  for (genvar n = 0; n < NumNetPorts; n++) begin : g_newest
    NewestPicked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        newer_any && rx_newer[n] |->
        sr_epoch_t'(rx_word_q[n].epoch - epoch_i.active) <=
        sr_epoch_t'(newer_pick - epoch_i.active));
  end

  // A far word never counts as newer, and in idle it always offers a step
  for (genvar n = 0; n < NumNetPorts; n++) begin : g_far
    FarNotNewer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_far[n] && rx_newer[n]));

    FarSteps :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rx_far[n] && !labeling |-> newer_any);

    // A far word eight after target offers a step while target can still move
    FarEightSteps :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rx_eight[n] |-> newer_any && epoch_newer(
        newer_pick, epoch_i.target
    ));

    // Exactly one of two epochs beats the other, so a port is never both far and flagged behind
    BehindNotFar :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(rx_behind[n] && (rx_far[n] || rx_newer[n])));

    // A lookahead word changes only to the qualifying kept word of the route epoch, or else to
    // the last stable word received, whatever its epoch
    LookaheadTaken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) look_valid_q[n] && (!$past(
        look_valid_q[n]
    ) || (look_word_q[n] != $past(
        look_word_q[n]
    ))) |-> $past(
        link_up_i[n]
    ) && ($past(
        route_final[n]
    ) ? (look_word_q[n] == $past(
        route_word[n]
    )) : ($past(
        rx_new_q[n] && rx_stable[n]
    ) && (look_word_q[n] == $past(
        rx_word_q[n]
    )))));

    LookaheadAnyEpoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        link_up_i[n] && !route_final[n] && rx_new_q[n] && rx_stable[n]
    ) |-> look_valid_q[n] && (look_word_q[n] == $past(
        rx_word_q[n]
    )));

    // Lookahead words of the route epoch carry a count of at least the diameter minus one
    FinalNearStable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) route_final[n] |->
        ({1'b0, route_word[n].stability} + 1'b1) >= {1'b0, diameter_q});
  end

  // A relabel is asked for only in idle and offers a step until the next start
  RelabelOnlyFromIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relabel_q && labeling |-> start_i);

  RelabelOffersStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) relabel_q && !labeling |-> newer_any);

  // A changed label, removal flag or last-plane hd bit in a kept word restarts the count
  WordChangeClearsCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|word_differs) && !start_i ##1 !start_i |=> ##1 count_q == '0);

  // A router never runs an epoch with a flagged neighbor left out
  BehindHoldsRun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_i |-> !$past(run_hold_o));

  RouteWordEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_word_o.epoch == epoch_i.route);

  // FLAGGED PORTS AND REMOVAL

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_flagged
    // A flagged port with no kept word of the target is safe in the labels
    for (genvar s = 0; s < MaxSubnets; s++) begin : g_subnet
      FlaggedSafeInLabels :
      assert property (@(posedge clk_i) disable iff (!rst_ni) flagged[n] |-> bad[n][s] == faulty[n]);

      FlaggedMasksFromLookahead :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          flagged[n] |-> blocked[n][s] ==
          (faulty[n] || !look_valid_q[n] || (look_word_q[n].label[s] != LabelSafe)));
    end

    // In draining such a port has no kept word of the route epoch, so its masks read exactly
    // the lookahead word it is routed with
    FlaggedMaskIsLookahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flagged[n] && draining && link_up_i[n] && look_valid_q[n] |->
        neighbor_word_o[n] == look_word_q[n]);

    // Removal comes from the kept word of the target, or else from the last word received
    RemovalFromLastWord :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exists_q[n] && link_up_q[n] && !override_i[n] |->
        faulty[n] == (target_valid[n] ? target_word[n].removal : rx_word_q[n].removal));
  end

  if (Cfg.RefreshPeriod < 4) begin : g_refresh_check
    $error("RefreshPeriod must be at least 4");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
