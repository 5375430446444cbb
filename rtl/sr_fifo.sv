// Small shift-register FIFO whose front entry drives the outputs straight from flops.
module sr_fifo #(
    parameter  int unsigned Depth      = 4,
    parameter  type         data_t     = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  push_i,
    input  data_t data_i,
    output logic  full_o,

    input  logic  pop_i,
    output logic  valid_o,
    output data_t data_o,

    output logic [CountWidth-1:0] count_o
);

  if (Depth < 2) begin : g_depth_check
    $error("sr_fifo needs at least two entries");
  end

  // Entry 0 is the front, valid_q is a thermometer code from bit 0
  logic  [Depth-1:0] valid_q;
  data_t             entry_q     [Depth];

  logic              do_pop;
  logic  [Depth-1:0] valid_above;
  logic  [Depth-1:0] valid_below;
  logic  [Depth-1:0] push_slot;
  logic  [Depth-1:0] load_input;
  logic  [Depth-2:0] load_next;

  assign do_pop = pop_i && valid_q[0];

  // ENTRY LOADS

  assign valid_above = {1'b0, valid_q[Depth-1:1]};
  assign valid_below = {valid_q[Depth-2:0], 1'b1};
  assign push_slot = do_pop ? (valid_q & ~valid_above) : (~valid_q & valid_below);
  assign load_input = {Depth{push_i}} & push_slot;
  assign load_next = {(Depth - 1) {do_pop}} & valid_q[Depth-1:1];

  for (genvar i = 0; i < Depth - 1; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (load_input[i]) entry_q[i] <= data_i;
      else if (load_next[i]) entry_q[i] <= entry_q[i+1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_input[Depth-1]) entry_q[Depth-1] <= data_i;
  end

  // OCCUPANCY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (push_i && !do_pop) begin
      valid_q <= {valid_q[Depth-2:0], 1'b1};
    end else if (do_pop && !push_i) begin
      valid_q <= {1'b0, valid_q[Depth-1:1]};
    end
  end

  assign full_o  = valid_q[Depth-1];
  assign valid_o = valid_q[0];
  assign data_o  = entry_q[0];
  assign count_o = CountWidth'($countones(valid_q));

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  Thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((valid_q & (valid_q + 1'b1)) == '0));

  NoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_i && full_o) |-> do_pop);

  NoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  logic front_held;
  assign front_held = valid_o && !pop_i;

  FrontValidHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_held |=> valid_o);

  FrontDataHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_held |=> $stable(data_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
