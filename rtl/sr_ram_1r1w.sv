// Flop RAM with one write port and one combinational read port.
module sr_ram_1r1w #(
    parameter  int unsigned Depth     = 32,
    parameter  int unsigned Width     = 128,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input logic                 write_i,
    input logic [AddrWidth-1:0] write_addr_i,
    input logic [    Width-1:0] write_data_i,

    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  // Data flops carry no reset, every entry is written before it is read
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (write_i) mem_q[write_addr_i] <= write_data_i;
  end

  assign read_data_o = mem_q[read_addr_i];

  // ASSERTIONS

`ifndef SYNTHESIS
  WriteInRange :
  assert property (@(posedge clk_i) write_i |-> int'(write_addr_i) < Depth);

  ReadInRange :
  assert property (@(posedge clk_i) int'(read_addr_i) < Depth);
`endif

endmodule
