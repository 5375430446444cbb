// Round-robin arbiter behind a priority-level mask.
module sr_arbiter #(
    parameter  int unsigned N          = 4,
    parameter  int unsigned NumLevels  = 4,
    localparam int unsigned LevelWidth = (NumLevels > 1) ? $clog2(NumLevels) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [N-1:0]                 req_i,
    input  logic [N-1:0][LevelWidth-1:0] level_i,  // higher level wins
    input  logic                         take_i,   // grant used, pointer moves
    output logic [N-1:0]                 grant_o
);

  // LEVEL MASK

  logic [NumLevels-1:0] level_busy;
  logic [NumLevels-1:0] higher_busy;
  logic [        N-1:0] top_req;

  always_comb begin
    level_busy = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req_i[i]) level_busy[level_i[i]] = 1'b1;
    end
  end

  always_comb begin
    higher_busy = '0;
    for (int unsigned l = 0; l + 1 < NumLevels; l++) begin
      for (int unsigned k = l + 1; k < NumLevels; k++) higher_busy[l] |= level_busy[k];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      top_req[i] = req_i[i] && !higher_busy[level_i[i]];
    end
  end

  // ROUND ROBIN

  // The last winner is stored one-hot, so the pointer update sits off the grant path
  logic [N-1:0] last_q;
  logic [N-1:0] above;  // requesters after the last winner
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;

  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      above[i] = passed;
      passed |= last_q[i];
    end
  end

  assign upper_req = top_req & above;

  always_comb begin
    logic upper_seen;
    logic lower_seen;
    upper_seen = 1'b0;
    lower_seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      upper_grant[i] = upper_req[i] && !upper_seen;
      lower_grant[i] = top_req[i] && !lower_seen;
      upper_seen |= upper_req[i];
      lower_seen |= top_req[i];
    end
  end

  assign grant_o = (|upper_req) ? upper_grant : lower_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (take_i) begin
      last_q <= grant_o;
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  LastOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(last_q));

  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  GrantToRequester :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  GrantWhenRequested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|grant_o));

  TakeNeedsGrant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (|grant_o));

  for (genvar i = 0; i < N; i++) begin : g_level_check
    LevelInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_i[i] |-> (int'(level_i[i]) < NumLevels));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
