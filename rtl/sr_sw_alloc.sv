// Separable input-first switch allocator with speculative head requests.
module sr_sw_alloc
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg      = SrCfg3d,
    localparam int unsigned NumPorts = 2 * Cfg.NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  sr_sa_req_t   [NumPorts-1:0][NumVcs-1:0] req_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input  logic         [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,
    input  sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] va_win_i,
    output sr_st_grant_t [NumPorts-1:0]             st_grant_o,
    output sr_xbar_sel_t [NumPorts-1:0]             xbar_sel_o
);

  // Levels from low to high: speculative, speculative old, normal, normal old
  localparam int unsigned LevelWidth = 2;

  typedef logic [LevelWidth-1:0] level_t;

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

  // RANKING

  // Higher level first, then requesters after the last winner, then the lower index
  function automatic logic ranks_ahead(level_t level_a, logic after_a, level_t level_b,
                                       logic after_b, logic lower_a);
    if (level_a != level_b) return level_a > level_b;
    if (after_a != after_b) return after_a;
    return lower_a;
  endfunction

  // ELIGIBLE REQUESTS

  logic   [NumPorts-1:0][NumVcs-1:0]               eligible;
  logic   [NumPorts-1:0][NumVcs-1:0]               confirmed;
  level_t [NumPorts-1:0][NumVcs-1:0]               level;
  logic   [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0] dest;  // one-hot output port

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        logic [NumPorts*NumVcs-1:0] hit;
        logic                       credit;
        logic                       free;

        for (int unsigned o = 0; o < NumPorts; o++) begin
          dest[p][v][o] = (req_i[p][v].port == sr_port_t'(o)) && can_request(p, v, o);
          for (int unsigned w = 0; w < NumVcs; w++) begin
            hit[o*NumVcs+w] = dest[p][v][o] && (req_i[p][v].vc == VcWidth'(w));
          end
        end
        credit = |(hit & ovc_credit_i);
        free = |(hit & ovc_free_i);

        // A speculative head never asks for an output VC that a worm holds
        eligible[p][v] = req_i[p][v].valid && credit && (!req_i[p][v].spec || free);
        level[p][v] = {!req_i[p][v].spec, req_i[p][v].age[AgeWidth-1]};

        confirmed[p][v] = !req_i[p][v].spec ||
            (va_win_i[p][v].valid && (va_win_i[p][v].port == req_i[p][v].port));
      end
    end
  end

  // INPUT STAGE

  logic [NumPorts-1:0][NumVcs-1:0] in_grant;
  logic [NumPorts-1:0][NumPorts-1:0] in_dest;  // one-hot output port of the winner
  logic [NumPorts-1:0] in_confirmed;
  logic [NumPorts-1:0] in_won;
  logic [NumPorts-1:0][VcWidth-1:0] in_vc;
  sr_port_t [NumPorts-1:0] in_port;
  logic [NumPorts-1:0][VcWidth-1:0] in_out_vc;
  level_t [NumPorts-1:0] in_level;

  // Both stages arbitrate as the round-robin arbiter behind a level mask, but every pair
  // of requesters is ranked ahead of time from levels and the last winner, so a grant is
  // one AND over the other requests. The serial mask and priority chain missed the 4D clock.
  logic [NumPorts-1:0][NumVcs-1:0] in_last_q;
  logic [NumPorts-1:0][NumVcs-1:0][NumVcs-1:0] in_ahead;  // [p][i][j]: VC j ranks ahead of VC i

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic [NumVcs-1:0] after_last;
      logic              passed;

      passed = 1'b0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        after_last[v] = passed;
        passed |= in_last_q[p][v];
      end

      for (int unsigned i = 0; i < NumVcs; i++) begin
        for (int unsigned j = 0; j < NumVcs; j++) begin
          in_ahead[p][i][j] = (j != i) &&
              ranks_ahead(level[p][j], after_last[j], level[p][i], after_last[i], j < i);
        end
        in_grant[p][i] = eligible[p][i] && !(|(eligible[p] & in_ahead[p][i]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_last_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (in_won[p]) in_last_q[p] <= in_grant[p];
      end
    end
  end

  // The winner always sits on the top eligible level, so its level is known before the grant
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      logic [NumVcs-1:0] normal;
      logic [NumVcs-1:0] old;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        normal[v] = eligible[p][v] && level[p][v][1];
        old[v]    = eligible[p][v] && level[p][v][0];
      end
      in_level[p][1] = |normal;
      in_level[p][0] = (|normal) ? |(normal & old) : |old;
    end
  end

  // One-hot selects, so the winner fields are an OR of the granted requests
  always_comb begin
    in_vc        = '0;
    in_port      = '0;
    in_dest      = '0;
    in_out_vc    = '0;
    in_confirmed = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (in_grant[p][v]) begin
          in_vc[p] |= VcWidth'(v);
          in_port[p] |= req_i[p][v].port;
          in_out_vc[p] |= req_i[p][v].vc;
          in_confirmed[p] |= confirmed[p][v];
          in_dest[p] |= dest[p][v];
        end
      end
    end
  end

  // OUTPUT STAGE

  logic [NumPorts-1:0][NumPorts-1:0]               out_req;
  logic [NumPorts-1:0][NumPorts-1:0]               out_grant;
  logic [NumPorts-1:0]                             out_kept;
  logic [NumPorts-1:0][NumPorts-1:0]               out_last_q;
  logic [NumPorts-1:0][NumPorts-1:0][NumPorts-1:0] out_ahead;  // [o][i][j]: input j ahead of i

  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned p = 0; p < NumPorts; p++) out_req[o][p] = in_dest[p][o];
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_out_kept
    assign out_kept[o] = |(out_grant[o] & in_confirmed);
  end

  always_comb begin
    for (int unsigned o = 0; o < NumPorts; o++) begin
      logic [NumPorts-1:0] after_last;
      logic                passed;

      passed = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        after_last[p] = passed;
        passed |= out_last_q[o][p];
      end

      for (int unsigned i = 0; i < NumPorts; i++) begin
        for (int unsigned j = 0; j < NumPorts; j++) begin
          out_ahead[o][i][j] = (j != i) &&
              ranks_ahead(in_level[j], after_last[j], in_level[i], after_last[i], j < i);
        end
        out_grant[o][i] = out_req[o][i] && !(|(out_req[o] & out_ahead[o][i]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_last_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NumPorts; o++) begin
        if (out_kept[o]) out_last_q[o] <= out_grant[o];
      end
    end
  end

  always_comb begin
    in_won = '0;
    for (int unsigned o = 0; o < NumPorts; o++) in_won |= out_grant[o] & in_confirmed;
  end

  // GRANT REGISTERS

  sr_st_grant_t [NumPorts-1:0] st_grant_q;
  sr_xbar_sel_t [NumPorts-1:0] xbar_sel_q;
  sr_st_grant_t [NumPorts-1:0] st_grant_d;
  sr_xbar_sel_t [NumPorts-1:0] xbar_sel_d;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      st_grant_d[p].valid = in_won[p];
      st_grant_d[p].vc    = in_vc[p];
      st_grant_d[p].port  = in_port[p];
    end

    for (int unsigned o = 0; o < NumPorts; o++) begin
      xbar_sel_d[o].valid   = out_kept[o];
      xbar_sel_d[o].in_port = '0;
      xbar_sel_d[o].vc      = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (out_grant[o][p]) begin
          xbar_sel_d[o].in_port |= sr_port_t'(p);
          xbar_sel_d[o].vc |= in_out_vc[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_grant_q <= '0;
      xbar_sel_q <= '0;
    end else begin
      st_grant_q <= st_grant_d;
      xbar_sel_q <= xbar_sel_d;
    end
  end

  assign st_grant_o = st_grant_q;
  assign xbar_sel_o = xbar_sel_q;

  // UNUSED REQUEST FIELDS

  logic unused_age;

  always_comb begin
    unused_age = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) unused_age ^= ^req_i[p][v].age[AgeWidth-2:0];
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  logic [NumPorts-1:0] in_normal;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) in_normal[p] = in_level[p][LevelWidth-1];
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_out_check
    OutputPortOneHot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(out_grant[o]));

    OutputLastOneHot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(out_last_q[o]));

    OutputGrantWhenRequested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|out_req[o]) |-> (|out_grant[o]));

    OutputGrantToRequester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_grant[o] == (out_grant[o] & out_req[o]));

    NormalFirstAtOutput :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|(out_req[o] & in_normal)) |-> (|(out_grant[o] & in_normal)));

    SelectMatchesGrant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        xbar_sel_o[o].valid |->
        int'(xbar_sel_o[o].in_port) < NumPorts &&
        st_grant_o[xbar_sel_o[o].in_port].valid &&
        st_grant_o[xbar_sel_o[o].in_port].port == sr_port_t'(o));
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_in_check
    logic [NumPorts-1:0] hits;

    always_comb begin
      for (int unsigned o = 0; o < NumPorts; o++) hits[o] = out_grant[o][p];
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
      logic shape_ok;

      assign shape_ok = (int'(req_i[p][v].port) < NumPorts) && can_request(
          p, v, int'(req_i[p][v].port)
      );

      RequestShape :
      assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[p][v].valid |-> shape_ok);
    end

    InputPortOneHot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_grant[p]));

    InputLastOneHot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_last_q[p]));

    InputGrantWhenRequested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|eligible[p]) |-> (|in_grant[p]));

    InputPortOneGrant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hits));

    InputGrantToRequester :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (in_grant[p] & ~eligible[p]) == '0);

    KeptSpeculationWon :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        st_grant_d[p].valid && req_i[p][st_grant_d[p].vc].spec |->
        va_win_i[p][st_grant_d[p].vc].valid &&
        va_win_i[p][st_grant_d[p].vc].port == st_grant_d[p].port);

    GrantHasSelect :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        st_grant_o[p].valid |->
        xbar_sel_o[st_grant_o[p].port].valid &&
        xbar_sel_o[st_grant_o[p].port].in_port == sr_port_t'(p));

    logic [NumVcs-1:0] normal;

    always_comb begin
      for (int unsigned v = 0; v < NumVcs; v++) normal[v] = !req_i[p][v].spec;
    end

    NormalFirstAtInput :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|(eligible[p] & normal)) |-> (|(in_grant[p] & normal)));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
