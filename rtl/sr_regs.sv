// APB register block with identity, straps, link state and per-port flit counters.
module sr_regs
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
    parameter  type         apb_req_t   = sr_apb_req_t,
    parameter  type         apb_rsp_t   = sr_apb_rsp_t,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    input sr_coords_t                   node_i,
    input sr_coords_t                   extent_i,
    input logic       [NumNetPorts-1:0] link_up_i,
    input logic       [NumNetPorts-1:0] flit_in_i,
    input logic       [NumNetPorts-1:0] flit_out_i,

    output sr_ctrl_cmd_t    cmd_o,
    input  sr_ctrl_status_t status_i
);

  assign cmd_o = '0;

  logic unused_status;
  assign unused_status = ^status_i;


  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  // REGISTER MAP

  localparam addr_t IdOffset = 12'h000;
  localparam addr_t BuildOffset = 12'h004;
  localparam addr_t StrapsOffset = 12'h008;
  localparam addr_t LinkOffset = 12'h00C;
  localparam addr_t CounterBase = 12'h100;  // FLIT_IN[p] at base + 8p, FLIT_OUT[p] 4 above
  localparam addr_t CounterStride = 12'h008;
  localparam addr_t FlitOutOffset = 12'h004;

  localparam data_t IdValue = 32'h5352_0001;

  // FLIT COUNTERS

  data_t [NumNetPorts-1:0] flit_in_q;
  data_t [NumNetPorts-1:0] flit_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_in_q  <= '0;
      flit_out_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NumNetPorts; n++) begin
        if (flit_in_i[n]) flit_in_q[n] <= flit_in_q[n] + 1'b1;
        if (flit_out_i[n]) flit_out_q[n] <= flit_out_q[n] + 1'b1;
      end
    end
  end

  // READ DECODE

  logic  access;
  logic  mapped;
  data_t read_data;

  assign access = apb_req_i.psel && apb_req_i.penable;

  // Counters are indexed by port number, so network port p sits at offset 8p and the
  // local port's pair at the base is left unmapped.
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (apb_req_i.paddr)
      IdOffset: read_data = IdValue;
      BuildOffset: begin
        read_data[3:0]  = 4'(Cfg.NumDims);
        read_data[11:4] = 8'(Cfg.BufDepth);
      end
      StrapsOffset: read_data = {extent_i, node_i};
      LinkOffset: read_data[NumNetPorts-1:0] = link_up_i;
      default: mapped = 1'b0;
    endcase

    for (int unsigned p = 1; p <= NumNetPorts; p++) begin
      addr_t in_offset;

      in_offset = CounterBase + addr_t'(p) * CounterStride;
      if (apb_req_i.paddr == in_offset) begin
        mapped    = 1'b1;
        read_data = flit_in_q[p-1];
      end
      if (apb_req_i.paddr == in_offset + FlitOutOffset) begin
        mapped    = 1'b1;
        read_data = flit_out_q[p-1];
      end
    end
  end

  // APB RESPONSE

  // Every register is read-only, so a write only reports a bad address
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.pslverr = access && !mapped;
    apb_rsp_o.prdata  = (access && !apb_req_i.pwrite && mapped) ? read_data : '0;
  end

  // INTERRUPT

  logic irq_q;

  // No interrupt source exists yet, so the register keeps its reset value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) irq_q <= 1'b0;
    else irq_q <= 1'b0;
  end

  assign irq_o = irq_q;

  logic unused_write;
  assign unused_write = ^{apb_req_i.pwdata, apb_req_i.pstrb};

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  SetupBeforeAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  logic setup;
  assign setup = apb_req_i.psel && !apb_req_i.penable;

  AddressStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_req_i.paddr));

  DirectionStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_req_i.pwrite));

  logic zero_data;
  assign zero_data = (apb_rsp_o.prdata == '0);

  ErrorZeroData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> zero_data);

  ErrorOnlyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> access);

  NoIrq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
