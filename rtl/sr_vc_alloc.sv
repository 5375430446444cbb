// Separable VC allocator, one age-masked round-robin arbiter per output VC.
module sr_vc_alloc
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_va_req_t   [NumPorts-1:0][NumVcs-1:0] req_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    output sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] grant_o,
    output sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] win_o,
    output logic         [NumPorts-1:0][NumVcs-1:0] alloc_o
);

  // Arbiter inputs are the input VCs of one class, index port * VcsPerClass + vc
  localparam int unsigned NumClassVcs = NumPorts * VcsPerClass;

  sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] grant_q;
  logic         [NumPorts-1:0][NumVcs-1:0] alloc_q;

  // REQUEST SHAPE

  // A network input port sends a packet back out on itself only on the last plane's hd+
  // port (the return after the top row detour) and ld+ port (the deroute turn at the
  // ld = 0 face). The local input has one VC per class.
  localparam int unsigned LastPlane = Cfg.NumDims - 2;
  localparam int unsigned LastLd = plane_ld_dim(Cfg.NumDims, 2'(LastPlane));
  localparam int unsigned LastHd = plane_hd_dim(Cfg.NumDims, 2'(LastPlane));
  localparam int unsigned LastLdPlus = int'(dim_port(LastLd, 1'b0));
  localparam int unsigned LastHdPlus = int'(dim_port(LastHd, 1'b0));
  localparam int unsigned LastLdMinus = int'(dim_port(LastLd, 1'b1));

  function automatic logic can_request(int unsigned in_port, int unsigned in_vc,
                                       int unsigned out_port);
    if (in_port == 0) return (in_vc % VcsPerClass) == 0;
    return (in_port != out_port) || (out_port == LastHdPlus) || (out_port == LastLdPlus) ||
        (out_port == LastLdMinus);
  endfunction

  // CANDIDATE CHOICE

  logic     [NumPorts-1:0][NumVcs-1:0]                      want_cand;
  sr_port_t [NumPorts-1:0][NumVcs-1:0]                      want_port;
  logic     [NumPorts-1:0][NumVcs-1:0][        VcWidth-1:0] want_vc;
  logic     [NumPorts-1:0][NumVcs-1:0][NumPorts*NumVcs-1:0] want_hit;  // one-hot output VC

  // Decode each candidate first, so the free mask only meets an AND-OR
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        logic [1:0][NumPorts*NumVcs-1:0] cand_hit;
        logic [1:0]                      cand_free;
        logic                            pref_free;
        logic                            other_free;
        logic                            pref;
        logic                            open;

        for (int unsigned c = 0; c < 2; c++) begin
          for (int unsigned o = 0; o < NumPorts; o++) begin
            for (int unsigned w = 0; w < NumVcs; w++) begin
              cand_hit[c][o*NumVcs+w] = req_i[p][v].cand_valid[c] &&
                  (req_i[p][v].cand_port[c] == sr_port_t'(o)) &&
                  (req_i[p][v].cand_vc[c] == VcWidth'(w)) && can_request(p, v, o);
            end
          end
          cand_free[c] = |(cand_hit[c] & ovc_free_i);
        end

        // The request is still up in the cycle the input port sees the registered grant
        pref = req_i[p][v].pref;
        open = req_i[p][v].valid && !grant_q[p][v].valid;
        pref_free = open && cand_free[pref];
        other_free = open && !cand_free[pref] && cand_free[!pref];

        want_hit[p][v] = ({(NumPorts * NumVcs) {pref_free}} & cand_hit[pref]) |
            ({(NumPorts * NumVcs) {other_free}} & cand_hit[!pref]);
        want_cand[p][v] = pref_free ? pref : !pref;
        want_port[p][v] = req_i[p][v].cand_port[want_cand[p][v]];
        want_vc[p][v] = req_i[p][v].cand_vc[want_cand[p][v]];
      end
    end
  end

  // OUTPUT VC ARBITERS

  logic [NumPorts-1:0][NumVcs-1:0][NumClassVcs-1:0] out_grant;

  for (genvar o = 0; o < NumPorts; o++) begin : g_out_port
    for (genvar w = 0; w < NumVcs; w++) begin : g_out_vc
      localparam int unsigned ClassBase = (w / VcsPerClass) * VcsPerClass;

      logic [NumClassVcs-1:0]      arb_req;
      logic [NumClassVcs-1:0][0:0] arb_level;

      for (genvar p = 0; p < NumPorts; p++) begin : g_in_port
        for (genvar x = 0; x < VcsPerClass; x++) begin : g_in_vc
          assign arb_req[p*VcsPerClass+x]   = want_hit[p][ClassBase+x][o*NumVcs+w];
          assign arb_level[p*VcsPerClass+x] = req_i[p][ClassBase+x].age[AgeWidth-1];
        end
      end

      sr_arbiter #(
          .N        (NumClassVcs),
          .NumLevels(2)
      ) u_arbiter (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (arb_req),
          .level_i(arb_level),
          .take_i (|out_grant[o][w]),
          .grant_o(out_grant[o][w])
      );
    end
  end

  // INPUT VC RESULT

  logic [NumPorts-1:0][NumVcs-1:0] won;

  always_comb begin
    won = '0;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned w = 0; w < NumVcs; w++) begin
        for (int unsigned p = 0; p < NumPorts; p++) begin
          for (int unsigned x = 0; x < VcsPerClass; x++) begin
            won[p][(w/VcsPerClass)*VcsPerClass+x] |= out_grant[o][w][p*VcsPerClass+x];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        win_o[p][v].valid = won[p][v];
        win_o[p][v].port  = want_port[p][v];
      end
    end
  end

  // GRANT REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      alloc_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          grant_q[p][v].valid <= won[p][v];
          grant_q[p][v].cand  <= want_cand[p][v];
        end
      end
      for (int unsigned o = 0; o < NumPorts; o++) begin
        for (int unsigned w = 0; w < NumVcs; w++) alloc_q[o][w] <= |out_grant[o][w];
      end
    end
  end

  assign grant_o = grant_q;
  assign alloc_o = alloc_q;

  // UNUSED REQUEST FIELDS

  logic unused_req;

  always_comb begin
    unused_req = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        unused_req ^= req_i[p][v].equal ^ (^req_i[p][v].age[AgeWidth-2:0]);
      end
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar o = 0; o < NumPorts; o++) begin : g_out_check
    for (genvar w = 0; w < NumVcs; w++) begin : g_vc_check
      OutputVcOneHot :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(out_grant[o][w]));

      AllocOnlyFree :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (|out_grant[o][w]) |-> ovc_free_i[o][w]);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_check
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
      logic [NumPorts*NumVcs-1:0] hits;

      always_comb begin
        hits = '0;
        for (int unsigned o = 0; o < NumPorts; o++) begin
          for (int unsigned w = 0; w < NumVcs; w++) begin
            if (w / VcsPerClass == v / VcsPerClass) begin
              hits[o*NumVcs+w] = out_grant[o][w][p*VcsPerClass+v%VcsPerClass];
            end
          end
        end
      end

      InputVcOneGrant :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hits));

      GrantToRequester :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          won[p][v] |-> req_i[p][v].valid && req_i[p][v].cand_valid[want_cand[p][v]]);

      WinMatchesCandidate :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          won[p][v] |-> hits[int'(want_port[p][v])*NumVcs+int'(want_vc[p][v])]);

      // Candidate 1 is taken only while candidate 0 is held
      PreferredFirst :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          won[p][v] && (want_cand[p][v] != req_i[p][v].pref) |->
          !req_i[p][v].cand_valid[req_i[p][v].pref] ||
          !ovc_free_i[req_i[p][v].cand_port[req_i[p][v].pref]]
                     [req_i[p][v].cand_vc[req_i[p][v].pref]]);

      // Without equal choices candidate 1 leads only when candidate 0 is not offered
      PrefZeroUnlessEqual :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          req_i[p][v].valid && !req_i[p][v].equal && req_i[p][v].pref |->
          !req_i[p][v].cand_valid[0]);

      for (genvar c = 0; c < 2; c++) begin : g_cand_check
        logic shape_ok;

        assign shape_ok = can_request(p, v, int'(req_i[p][v].cand_port[c]));

        CandidateShape :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            req_i[p][v].valid && req_i[p][v].cand_valid[c] |-> shape_ok);

        CandidateInBuild :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            req_i[p][v].valid && req_i[p][v].cand_valid[c] |->
            int'(req_i[p][v].cand_port[c]) < NumPorts);

        CandidateSameClass :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            req_i[p][v].valid && req_i[p][v].cand_valid[c] |->
            req_i[p][v].cand_vc[c][VcWidth-1] == 1'(v / VcsPerClass));
      end
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
