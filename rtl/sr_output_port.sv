// Network output port with the output register, credit counters, output VC state and link-down records.
module sr_output_port
  import sr_pkg::*;
#(
    parameter sr_cfg_t  Cfg       = SrCfg3d,
    parameter sr_port_t PortIndex = sr_port_t'(1),
    parameter type      flit_t    = sr_flit_t,
    parameter type      credit_t  = sr_credit_t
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
    input  logic           record_ready_i,

    output logic toward_o
);

  localparam int unsigned PoolSize = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;
  localparam int unsigned MaxOut = Cfg.ReservedPerVc + PoolSize;
  localparam int unsigned CountWidth = $clog2(MaxOut + 1);
  localparam int unsigned PoolWidth = $clog2(PoolSize + 1);

  // A VC takes a pool slot only while its share is below ShareScale times the free pool
  localparam int unsigned ShareScale = 2;
  localparam int unsigned ShareLimit = ShareScale * PoolSize;
  localparam int unsigned ShareWidth = $clog2(PoolSize + ShareLimit + 1);
  localparam int unsigned ShareMax = (ShareLimit - 1) / (ShareScale + 1) + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PoolWidth-1:0] pool_t;
  typedef logic [ShareWidth-1:0] share_t;

  localparam count_t Reserved = count_t'(Cfg.ReservedPerVc);
  localparam pool_t PoolFull = pool_t'(PoolSize);

  // OUTPUT REGISTER

  logic     link_up_q;
  logic     reporting_q;  // unconfirmed records of the last drop still wait, so nothing is sent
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

  // The credited VC is also registered decoded, which keeps the decode off the credit
  // output path. Only the checks read the encoded copy.
  logic                       credit_valid_q;
  logic [        VcWidth-1:0] credit_vc_q;
  logic [         NumVcs-1:0] credit_vc_hit_q;
  logic [CreditInitWidth-1:0] credit_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q  <= 1'b0;
      credit_vc_q     <= '0;
      credit_vc_hit_q <= '0;
      credit_init_q   <= '0;
    end else if (!link_up_i) begin
      credit_valid_q  <= 1'b0;
      credit_vc_q     <= '0;
      credit_vc_hit_q <= '0;
      credit_init_q   <= '0;
    end else begin
      credit_valid_q <= credit_i.valid;
      credit_vc_q    <= credit_i.vc;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        credit_vc_hit_q[v] <= credit_i.valid && (credit_i.vc == VcWidth'(v));
      end
      credit_init_q <= credit_i.init;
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
  share_t [NumVcs-1:0] share_q;  // own pool use plus ShareScale times the pool in use
  share_t [NumVcs-1:0] share_d;
  logic   [NumVcs-1:0] sent;
  logic   [NumVcs-1:0] credited;
  logic   [NumVcs-1:0] take;
  logic   [NumVcs-1:0] give;

  logic                pool_take;
  logic                pool_give;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      // A VC whose counts were cleared by a drop charges nothing for a grant made before it
      sent[v] = sel_i.valid && (sel_i.vc == VcWidth'(v)) && ready_q[v];
      credited[v] = credit_vc_hit_q[v];
      out_d[v] = out_q[v] + count_t'(sent[v]) - count_t'(credited[v]);
      take[v] = sent[v] && !credited[v] && (out_q[v] >= Reserved);
      give[v] = credited[v] && !sent[v] && (out_q[v] > Reserved);
    end
    pool_take   = |take;
    pool_give   = |give;
    pool_used_d = pool_used_q + pool_t'(pool_take) - pool_t'(pool_give);

    for (int unsigned v = 0; v < NumVcs; v++) begin
      share_d[v] = share_q[v] + share_t'(take[v]) - share_t'(give[v]) +
          share_t'(ShareScale * int'(pool_take)) - share_t'(ShareScale * int'(pool_give));
    end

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
      share_q      <= '0;
    end else if (!link_up_i) begin
      out_q        <= '0;
      ready_q      <= '0;
      pool_ready_q <= 1'b0;
      pool_used_q  <= '0;
      share_q      <= '0;
    end else begin
      out_q        <= out_d;
      ready_q      <= ready_d;
      pool_ready_q <= pool_ready_d;
      pool_used_q  <= pool_used_d;
      share_q      <= share_d;
    end
  end

  // Credit is judged on the next-state counts, so the flit named by the registered grant
  // is already charged and a credit in the input register can be reused at once.
  // Every compare is taken on the registered counts against constants and the one-bit
  // updates only pick among them, which keeps adders off the allocator path.
  // A grant in the cycle the link falls is dropped at the output register.
  // The grant arrives late, so the credit outputs are worked out for each VC it can charge
  // and for no grant, and the grant only picks one of these sets at the end.
  localparam int unsigned NumCases = NumVcs + 1;  // case c charges VC c, the last case none

  logic [  NumVcs-1:0][6:0]        share_below;  // index k: share_q below ShareLimit + 3 - k
  logic [NumCases-1:0][NumVcs-1:0] case_sent;
  logic [NumCases-1:0][NumVcs-1:0] case_take;
  logic [NumCases-1:0][NumVcs-1:0] case_give;
  logic [NumCases-1:0]             case_pool_take;
  logic [NumCases-1:0]             case_pool_give;
  logic [NumCases-1:0][NumVcs-1:0] case_reserved_free;
  logic [NumCases-1:0][NumVcs-1:0] case_share_open;

  // Kept as a net, so that synthesis maps the grant select after the cases and does not
  // fold the late grant into their logic
  (* keep *)
  logic [NumCases-1:0][NumVcs-1:0] case_credit;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      for (int unsigned k = 0; k < 7; k++) begin
        share_below[v][k] = share_q[v] < share_t'(ShareLimit + 3 - k);
      end
    end

    for (int unsigned c = 0; c < NumCases; c++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        case_sent[c][v] = (c == v) && ready_q[v];
        case_take[c][v] = case_sent[c][v] && !credited[v] && (out_q[v] >= Reserved);
        case_give[c][v] = credited[v] && !case_sent[c][v] && (out_q[v] > Reserved);
      end
      case_pool_take[c] = |case_take[c];
      case_pool_give[c] = |case_give[c];

      for (int unsigned v = 0; v < NumVcs; v++) begin
        case_reserved_free[c][v] = (out_q[v] < Reserved - 1'b1) ||
            ((out_q[v] == Reserved - 1'b1) && !(case_sent[c][v] && !credited[v])) ||
            ((out_q[v] == Reserved) && credited[v] && !case_sent[c][v]);

        // Index 3 plus this cycle's change of the share sum
        unique case ({
          case_take[c][v], case_give[c][v], case_pool_take[c], case_pool_give[c]
        })
          4'b0010: case_share_open[c][v] = share_below[v][5];
          4'b1010: case_share_open[c][v] = share_below[v][6];
          4'b0001: case_share_open[c][v] = share_below[v][1];
          4'b0101: case_share_open[c][v] = share_below[v][0];
          4'b1011: case_share_open[c][v] = share_below[v][4];
          4'b0111: case_share_open[c][v] = share_below[v][2];
          default: case_share_open[c][v] = share_below[v][3];
        endcase
      end

      case_credit[c] = {NumVcs{link_up_q && !reporting_q}} & ready_d &
          (case_reserved_free[c] | ({NumVcs{pool_ready_d}} & case_share_open[c]));
    end

    ovc_credit_o = sel_i.valid ? case_credit[sel_i.vc] : case_credit[NumCases-1];
  end

  // OUTPUT VC STATE

  logic [NumVcs-1:0] busy_q;
  logic [NumVcs-1:0] release_vc;
  logic [NumVcs-1:0] claim;

  // A tail releases its VC even when the link drop kept it off the pins
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      release_vc[v] = sel_i.valid && (sel_i.vc == VcWidth'(v)) && xbar_flit_i.tail;
    end
  end

  // An allocation made in the first cycle the link was down arrives after the release,
  // so it is ignored here and the input VC sees the port down instead.
  assign claim = alloc_i & {NumVcs{link_up_q}};

  // A single-flit packet is allocated and released in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= '0;
    else if (!link_up_i) busy_q <= '0;
    else busy_q <= (busy_q | claim) & ~release_vc;
  end

  assign ovc_free_o = {NumVcs{link_up_q && !reporting_q}} & ~busy_q & ~alloc_i;

  // PACKET HISTORY

  localparam int unsigned HistoryDepth = Cfg.LinkLatency + Cfg.LinkSkew;
  localparam int unsigned SlotWidth = (HistoryDepth > 1) ? $clog2(HistoryDepth) : 1;

  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic [TagWidth-1:0] tag;
    sr_coords_t          src;
    sr_coords_t          dst;
  } packet_t;

  localparam slot_t SlotLast = slot_t'(HistoryDepth - 1);

  // Header fields of the packet on each output VC, taken as its head enters the register
  sr_header_t              xbar_header;
  packet_t    [NumVcs-1:0] packet_q;

  assign xbar_header = sr_header_t'(xbar_flit_i.data[HeaderWidth-1:0]);

  always_ff @(posedge clk_i) begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (sel_i.valid && xbar_flit_i.head && (sel_i.vc == VcWidth'(v))) begin
        packet_q[v] <= '{
            vc: VcWidth'(v),
            tag: xbar_header.tag,
            src: xbar_header.src,
            dst: xbar_header.dst
        };
      end
    end
  end

  // One slot per cycle of the window. While the link is up the slot under slot_q is rewritten
  // every cycle, with the tail sent in that cycle or with nothing, so an entry leaves by being
  // overwritten HistoryDepth cycles later. At a link drop the filled slots become reports.
  // The port then sends nothing until the last report is taken, because a new tail would
  // overwrite a report.
  logic                       tail_sent;
  logic                       link_drop;
  logic                       history_write;
  slot_t                      slot_q;  // slot written in this cycle
  logic    [HistoryDepth-1:0] slot_full_q;
  packet_t [HistoryDepth-1:0] slot_packet_q;

  assign tail_sent     = flit_o.valid && flit_o.tail && link_up_i;
  assign link_drop     = link_up_q && !link_up_i;
  assign history_write = link_up_i && !reporting_q;

  // UNCONFIRMED RECORDS

  logic    [HistoryDepth-1:0] report_pick;
  logic    [HistoryDepth-1:0] report_left;
  logic                       offer_load;
  logic                       offer_valid_q;
  packet_t                    offer_q;

  assign offer_load = !offer_valid_q || record_ready_i;

  // The hold lasts until the last record has been taken, not just offered
  logic offer_valid_d;

  assign offer_valid_d = offer_load ? (reporting_q && (|slot_full_q)) : offer_valid_q;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < HistoryDepth; i++) begin
      report_pick[i] = reporting_q && offer_load && slot_full_q[i] && !seen;
      seen |= slot_full_q[i];
    end
  end

  assign report_left = slot_full_q & ~report_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      slot_full_q   <= '0;
      reporting_q   <= 1'b0;
      offer_valid_q <= 1'b0;
    end else begin
      if (history_write) begin
        slot_q              <= (slot_q == SlotLast) ? '0 : slot_q + 1'b1;
        slot_full_q[slot_q] <= tail_sent;
      end else begin
        slot_full_q <= report_left;
      end
      reporting_q   <= (link_drop || reporting_q) && ((|report_left) || offer_valid_d);
      offer_valid_q <= offer_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (history_write && tail_sent) slot_packet_q[slot_q] <= packet_q[flit_q.vc];
    for (int unsigned i = 0; i < HistoryDepth; i++) begin
      if (report_pick[i]) offer_q <= slot_packet_q[i];
    end
  end

  always_comb begin
    record_o              = '0;
    record_o.valid        = offer_valid_q;
    record_o.record.kind  = RecordUnconfirmed;
    record_o.record.port  = PortIndex;
    record_o.record.vc    = offer_q.vc;
    record_o.record.epoch = '0;
    record_o.record.tag   = offer_q.tag;
    record_o.record.src   = offer_q.src;
    record_o.record.dst   = offer_q.dst;
  end

  // PORT IN USE

  // Node removal reads this as the sideband toward bit. The history slots keep it set until
  // the last tail has been off the pins for the whole window, which covers the wire.
  assign toward_o = (busy_q != '0) || flit_valid_q || (slot_full_q != '0) || reporting_q ||
      offer_valid_q;

  // Only the assertions look at these select and flit fields
  logic unused_fields;
  assign unused_fields = ^{sel_i.in_port, xbar_flit_i.valid, xbar_flit_i.vc,
                           xbar_header.age, xbar_header.route, xbar_header.epoch,
                           xbar_header.ordered, xbar_header.msg_class};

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

  NoCountWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_q |-> out_q == '0 && ready_q == '0 && !pool_ready_q);

  NoBusyWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_q |-> busy_q == '0);

  NoBusyAfterDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |=> busy_q == '0);

  NoClaimWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_q |=> busy_q == '0);

  NoFlitAfterDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |=> !flit_o.valid);

  NoGrantWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_q |-> ovc_free_o == '0 && ovc_credit_o == '0);

  logic                             written_q;
  slot_t                            written_slot_q;
  logic                             written_tail_q;
  packet_t                          written_packet_q;
  logic    [            31:0]       cycle_q;
  logic    [HistoryDepth-1:0][31:0] slot_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q        <= 1'b0;
      written_slot_q   <= '0;
      written_tail_q   <= 1'b0;
      written_packet_q <= '0;
      cycle_q          <= '0;
      slot_cycle_q     <= '0;
    end else begin
      written_q        <= history_write;
      written_slot_q   <= slot_q;
      written_tail_q   <= tail_sent;
      written_packet_q <= packet_q[flit_q.vc];
      cycle_q          <= cycle_q + 1'b1;
      if (history_write) slot_cycle_q[slot_q] <= cycle_q;
    end
  end

  // The slot written last holds exactly the tail that was on the pins with the link up
  HistoryOnlySentTails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_q |-> (slot_full_q[written_slot_q] == written_tail_q) &&
      (!written_tail_q || (slot_packet_q[written_slot_q] == written_packet_q)));

  // Every tail in the history was sent within the last HistoryDepth cycles
  for (genvar i = 0; i < HistoryDepth; i++) begin : g_slot_check
    HistoryWithinWindow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_full_q[i] && !reporting_q |-> cycle_q - slot_cycle_q[i] <= 32'(HistoryDepth));
  end

  HistoryClearedWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_q && !reporting_q |-> slot_full_q == '0);

  // A tail sent while reports wait would overwrite one of them
  NoFlitWhileReporting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reporting_q |-> !flit_o.valid);

  // The port stays held while a record is still on offer
  HeldWhileOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_o.valid |-> reporting_q);

  ReportingOnlyAfterDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(reporting_q) |-> $past(link_drop));

  RecordHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_o.valid && !record_ready_i |=> record_o.valid && $stable(
      record_o.record
  ));

  RecordAfterDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_drop && (|slot_full_q) |=> reporting_q);

  // A held port offers no VC and no credit, whatever its link does
  HeldPortNotFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reporting_q |-> ovc_free_o == '0 && ovc_credit_o == '0);

  // Records follow each other without a gap: the first in the cycle after the hold starts,
  // each further one in the cycle after a take, and the hold ends after the last take
  OfferEveryHeldCycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reporting_q && !record_o.valid |-> $rose(
      reporting_q
  ) && (|slot_full_q));

  NextRecordAfterTake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_o.valid && record_ready_i && (|slot_full_q) |=> record_o.valid);

  HoldEndsAfterLastTake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_o.valid && record_ready_i && !(|slot_full_q) |=> !reporting_q);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
    CountInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_q[v] <= count_t'(MaxOut));

    CountOnlyAfterInit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_q[v] |-> out_q[v] == '0);

    NoCreditUnderflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credited[v] |-> out_q[v] != '0);

    ShareMatchesCounts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(share_q[v]) == ((out_q[v] > Reserved) ? int'(out_q[v]) - int'(Reserved) : 0) +
        ShareScale * int'(pool_used_q));

    ShareNeverExceeded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_q[v] <= Reserved + count_t'(ShareMax));

    // Checked on the registered counts, independent of the credit output logic
    SentWithCredit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (launch && (sel_i.vc == VcWidth'(v))) |->
        ready_q[v] && ((out_q[v] < Reserved) || (pool_ready_q &&
        (int'(out_q[v]) - int'(Reserved) < int'(ShareScale) * (int'(PoolFull) - int'(pool_used_q))))));

    AllocOnlyFree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i[v] |-> !busy_q[v]);

    SendOnlyHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sent[v] |-> busy_q[v] || claim[v]);
  end

  // The credit case picked by the grant charges exactly what the counters are charged
  logic [VcWidth:0] picked_case;

  assign picked_case = sel_i.valid ? {1'b0, sel_i.vc} : (VcWidth + 1)'(NumCases - 1);

  PickedCaseMatchesCharge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      case_sent[picked_case] == sent && case_take[picked_case] == take &&
      case_give[picked_case] == give);

  FlitMatchesSelect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_i.valid |->
      xbar_flit_i.valid && (xbar_flit_i.vc == sel_i.vc));

  NoFlitInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !flit_o.valid);

  NoRecordInReset :
  assert property (@(posedge clk_i) !rst_ni |-> !record_o.valid);

  // Credit invariants used by the unbounded proof
  NoCreditHeldWhileDown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !link_up_q |-> !credit_valid_q && credit_init_q == '0);

  FlitOnlyWhileUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_o.valid |-> link_up_q);

  for (genvar v = 0; v < NumVcs; v++) begin : g_credit_check
    CreditDecodeMatches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credit_vc_hit_q[v] == (credit_valid_q && (credit_vc_q == VcWidth'(v))));

    ReservedOnlyBeforePool :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pool_ready_q |-> out_q[v] <= Reserved);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
