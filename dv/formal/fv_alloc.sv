// Formal harness of the VC and switch allocators with unconstrained legal requests.
module fv_alloc
  import sr_pkg::*;
#(
    parameter  int unsigned NumDims  = 3,
    localparam sr_cfg_t     Cfg      = (NumDims == 4) ? SrCfg4d : SrCfg3d,
    localparam int unsigned NumPorts = 2 * NumDims + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_va_req_t [NumPorts-1:0][NumVcs-1:0] va_req_i,
    input sr_sa_req_t [NumPorts-1:0][NumVcs-1:0] sa_req_i,
    input logic       [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic       [NumPorts-1:0][NumVcs-1:0] ovc_credit_i
);

  sr_va_grant_t [NumPorts-1:0][NumVcs-1:0] va_grant;
  sr_va_win_t   [NumPorts-1:0][NumVcs-1:0] va_win;
  logic         [NumPorts-1:0][NumVcs-1:0] va_alloc;
  sr_st_grant_t [NumPorts-1:0]             st_grant;
  sr_xbar_sel_t [NumPorts-1:0]             xbar_sel;

  sr_vc_alloc #(
      .Cfg(Cfg)
  ) u_vc_alloc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (va_req_i),
      .ovc_free_i(ovc_free_i),
      .grant_o   (va_grant),
      .win_o     (va_win),
      .alloc_o   (va_alloc)
  );

  sr_sw_alloc #(
      .Cfg(Cfg)
  ) u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (sa_req_i),
      .ovc_free_i  (ovc_free_i),
      .ovc_credit_i(ovc_credit_i),
      .va_win_i    (va_win),
      .st_grant_o  (st_grant),
      .xbar_sel_o  (xbar_sel)
  );

  // REQUEST SHAPE

  // The input ports only ever offer requests of this shape
  function automatic logic legal_port(int unsigned in_port, int unsigned in_vc, sr_port_t port);
    if (int'(port) >= NumPorts) return 1'b0;
    if (in_port == 0) return (in_vc % VcsPerClass) == 0;
    // The last plane's hd+, ld+ and ld- hops may leave by the arrival port
    return int'(port) != in_port || int'(port) == ((NumDims == 4) ? 5 : 3) ||
        int'(port) == ((NumDims == 4) ? 7 : 5) || int'(port) == ((NumDims == 4) ? 8 : 6);
  endfunction

  logic requests_legal;

  always_comb begin
    requests_legal = 1'b1;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          if (va_req_i[p][v].valid && va_req_i[p][v].cand_valid[c]) begin
            requests_legal &= legal_port(p, v, va_req_i[p][v].cand_port[c]);
            requests_legal &= va_req_i[p][v].cand_vc[c][VcWidth-1] == 1'(v / VcsPerClass);
          end
        end
        if (va_req_i[p][v].valid && !va_req_i[p][v].equal) requests_legal &= !va_req_i[p][v].pref;
        if (sa_req_i[p][v].valid) begin
          requests_legal &= legal_port(p, v, sa_req_i[p][v].port);
          requests_legal &= sa_req_i[p][v].vc[VcWidth-1] == 1'(v / VcsPerClass);
        end
      end
    end
  end

  always_comb assume (requests_legal);

  // Reset in the first cycle only, so the proof starts from the reset state
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // PREVIOUS CYCLE

  sr_va_req_t [NumPorts-1:0][NumVcs-1:0] va_req_q;
  sr_sa_req_t [NumPorts-1:0][NumVcs-1:0] sa_req_q;
  logic       [NumPorts-1:0][NumVcs-1:0] ovc_free_q;
  logic       [NumPorts-1:0][NumVcs-1:0] ovc_credit_q;
  logic                                  live_q;

  always_ff @(posedge clk_i) begin
    va_req_q     <= va_req_i;
    sa_req_q     <= sa_req_i;
    ovc_free_q   <= ovc_free_i;
    ovc_credit_q <= ovc_credit_i;
    live_q       <= rst_ni;
  end

  // VC ALLOCATION

  // Each output VC is granted to at most one input VC, only when it was free
  logic vc_grants_ok;

  always_comb begin
    vc_grants_ok = 1'b1;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      for (int unsigned w = 0; w < NumVcs; w++) begin
        int unsigned takers;
        takers = 0;
        for (int unsigned p = 0; p < NumPorts; p++) begin
          for (int unsigned v = 0; v < NumVcs; v++) begin
            logic cand;
            cand = va_grant[p][v].cand;
            if (va_grant[p][v].valid && va_req_q[p][v].cand_valid[cand] &&
                (va_req_q[p][v].cand_port[cand] == sr_port_t'(o)) &&
                (va_req_q[p][v].cand_vc[cand] == VcWidth'(w))) begin
              takers++;
            end
          end
        end
        if (takers > 1) vc_grants_ok = 1'b0;
        if (va_alloc[o][w] != (takers == 1)) vc_grants_ok = 1'b0;
        if (va_alloc[o][w] && !ovc_free_q[o][w]) vc_grants_ok = 1'b0;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (va_grant[p][v].valid && !va_req_q[p][v].valid) vc_grants_ok = 1'b0;
        if (va_grant[p][v].valid && !va_req_q[p][v].cand_valid[va_grant[p][v].cand]) begin
          vc_grants_ok = 1'b0;
        end
      end
    end
  end

  // SWITCH ALLOCATION

  // One flit per output port and one read per input port, each from a request with credit
  logic sw_grants_ok;

  always_comb begin
    sw_grants_ok = 1'b1;
    for (int unsigned o = 0; o < NumPorts; o++) begin
      int unsigned senders;
      senders = 0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (st_grant[p].valid && (st_grant[p].port == sr_port_t'(o))) begin
          senders++;
          if (!xbar_sel[o].valid || (xbar_sel[o].in_port != sr_port_t'(p))) sw_grants_ok = 1'b0;
          if (xbar_sel[o].vc != sa_req_q[p][st_grant[p].vc].vc) sw_grants_ok = 1'b0;
        end
      end
      if (senders > 1) sw_grants_ok = 1'b0;
      if (xbar_sel[o].valid && (senders == 0)) sw_grants_ok = 1'b0;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (st_grant[p].valid) begin
        sr_sa_req_t request;
        request = sa_req_q[p][st_grant[p].vc];
        if (!request.valid || (request.port != st_grant[p].port)) sw_grants_ok = 1'b0;
        if (!ovc_credit_q[request.port][request.vc]) sw_grants_ok = 1'b0;
      end
    end
  end

  // PROPERTIES

  VcGrantsOneHot :
  assert property (@(posedge clk_i) !live_q || !rst_ni || vc_grants_ok);

  SwitchGrantsOneHot :
  assert property (@(posedge clk_i) !live_q || !rst_ni || sw_grants_ok);

endmodule
