// APB register block with fault control, fault records, counters and the interrupt.
module sr_regs
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
    parameter  type         apb_req_t   = sr_apb_req_t,
    parameter  type         apb_rsp_t   = sr_apb_rsp_t,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1,
    localparam int unsigned NumSubnets  = 2 * (Cfg.NumDims - 1)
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

  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  // REGISTER MAP

  localparam addr_t IdOffset = 12'h000;
  localparam addr_t BuildOffset = 12'h004;
  localparam addr_t StrapsOffset = 12'h008;
  localparam addr_t LinkOffset = 12'h00C;
  localparam addr_t EpochOffset = 12'h010;
  localparam addr_t LabelOffset = 12'h014;
  localparam addr_t OverrideOffset = 12'h018;
  localparam addr_t RemovalOffset = 12'h01C;
  localparam addr_t RecordCountOffset = 12'h020;
  localparam addr_t RecordLostOffset = 12'h024;
  localparam addr_t RecordLowOffset = 12'h028;
  localparam addr_t RecordHighOffset = 12'h02C;
  localparam addr_t RecordPopOffset = 12'h030;
  localparam addr_t IrqStatusOffset = 12'h040;
  localparam addr_t IrqEnableOffset = 12'h044;

  // FLIT_IN[p] at 0x100 + 8p, FLIT_OUT[p] at 0x104 + 8p, ERRORS[p] at 0x200 + 4p
  localparam logic [3:0] FlitWindow = 4'h1;
  localparam logic [3:0] ErrorsWindow = 4'h2;

  localparam data_t IdValue = 32'h5352_0001;

  // Interrupt status bits
  localparam int unsigned NumIrqs = 4;
  localparam int unsigned IrqEpoch = 0;
  localparam int unsigned IrqRecord = 1;
  localparam int unsigned IrqOverflow = 2;
  localparam int unsigned IrqRemoved = 3;

  // ACCESS DECODE

  logic access;
  logic write;
  logic override_write;
  logic removal_write;
  logic pop_write;
  logic status_write;
  logic enable_write;

  // Gated by the reset, so no transfer is taken while in reset
  assign access = rst_ni && apb_req_i.psel && apb_req_i.penable;
  assign write = access && apb_req_i.pwrite;

  assign override_write = write && (apb_req_i.paddr == OverrideOffset);
  assign removal_write = write && (apb_req_i.paddr == RemovalOffset);
  assign pop_write = write && (apb_req_i.paddr == RecordPopOffset);
  assign status_write = write && (apb_req_i.paddr == IrqStatusOffset);
  assign enable_write = write && (apb_req_i.paddr == IrqEnableOffset);

  // FAULT CONTROL

  logic [NumNetPorts-1:0] override_q;
  logic                   override_change;
  logic                   override_pulse_q;
  logic                   removal_q;
  logic                   pop_pulse_q;

  assign override_change = override_write && (apb_req_i.pwdata[NumNetPorts-1:0] != override_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      override_q       <= '0;
      override_pulse_q <= 1'b0;
      removal_q        <= 1'b0;
      pop_pulse_q      <= 1'b0;
    end else begin
      if (override_write) override_q <= apb_req_i.pwdata[NumNetPorts-1:0];
      if (removal_write) removal_q <= apb_req_i.pwdata[0];
      override_pulse_q <= override_change;
      pop_pulse_q      <= pop_write;
    end
  end

  always_comb begin
    cmd_o                                 = '0;
    cmd_o.fault_override[NumNetPorts-1:0] = override_q;
    cmd_o.override_write                  = override_pulse_q;
    cmd_o.removal                         = removal_q;
    cmd_o.record_pop                      = pop_pulse_q;
  end

  // RECORD EVENTS

  logic  record_event;
  logic  error_event;
  data_t record_lost_q;

  assign record_event = status_i.record_push || status_i.record_drop;
  assign error_event  = record_event && (status_i.event_kind != RecordEpochChange);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) record_lost_q <= '0;
    else if (status_i.record_drop && (record_lost_q != '1)) record_lost_q <= record_lost_q + 1'b1;
  end

  // COUNTERS

  data_t [NumNetPorts-1:0] flit_in_q;
  data_t [NumNetPorts-1:0] flit_out_q;
  data_t [   NumPorts-1:0] errors_q;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (error_event && (status_i.event_port == sr_port_t'(p)))
          errors_q[p] <= errors_q[p] + 1'b1;
      end
    end
  end

  // INTERRUPT

  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_event;
  logic [NumIrqs-1:0] irq_clear;
  logic               removal_done_q;
  logic               irq_q;

  always_comb begin
    irq_event              = '0;
    irq_event[IrqEpoch]    = status_i.epoch_run;
    irq_event[IrqRecord]   = status_i.record_push;
    irq_event[IrqOverflow] = status_i.record_drop;
    irq_event[IrqRemoved]  = status_i.removal_done && !removal_done_q;
  end

  assign irq_clear = status_write ? apb_req_i.pwdata[NumIrqs-1:0] : '0;

  // A new event wins over a clear of the same bit in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      removal_done_q <= 1'b0;
      irq_q          <= 1'b0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_event;
      removal_done_q <= status_i.removal_done;
      irq_q          <= |(irq_status_q & irq_enable_q);
      if (enable_write) irq_enable_q <= apb_req_i.pwdata[NumIrqs-1:0];
    end
  end

  assign irq_o = irq_q;

  // READ DECODE

  logic        mapped;
  data_t       read_data;
  logic  [4:0] flit_port;
  logic  [5:0] errors_port;
  logic        flit_window;
  logic        errors_window;
  logic        aligned;

  assign aligned = (apb_req_i.paddr[1:0] == 2'b00);
  assign flit_window = aligned && (apb_req_i.paddr[11:8] == FlitWindow);
  assign errors_window = aligned && (apb_req_i.paddr[11:8] == ErrorsWindow);
  assign flit_port = apb_req_i.paddr[7:3];
  assign errors_port = apb_req_i.paddr[7:2];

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
      EpochOffset: begin
        read_data[3:0]   = status_i.epoch.active;
        read_data[7:4]   = status_i.epoch.target;
        read_data[11:8]  = status_i.epoch.route;
        read_data[13:12] = status_i.epoch.phase;
        read_data[16]    = status_i.epoch_change;
      end
      LabelOffset: read_data[2*NumSubnets-1:0] = status_i.label[NumSubnets-1:0];
      OverrideOffset: read_data[NumNetPorts-1:0] = override_q;
      RemovalOffset: read_data[1:0] = {status_i.removal_done, removal_q};
      RecordCountOffset: read_data[RecordCountWidth-1:0] = status_i.record_count;
      RecordLostOffset: read_data = record_lost_q;
      RecordLowOffset: begin
        if (status_i.record_valid) read_data = {status_i.record.src, status_i.record.dst};
      end
      RecordHighOffset: begin
        if (status_i.record_valid) begin
          read_data[15:0]  = status_i.record.tag;
          read_data[19:16] = status_i.record.epoch;
          read_data[21:20] = status_i.record.vc;
          read_data[25:22] = status_i.record.port;
          read_data[28:26] = status_i.record.kind;
          read_data[31]    = 1'b1;
        end
      end
      RecordPopOffset: read_data = '0;
      IrqStatusOffset: read_data[NumIrqs-1:0] = irq_status_q;
      IrqEnableOffset: read_data[NumIrqs-1:0] = irq_enable_q;
      default: mapped = 1'b0;
    endcase

    // Counters of port p, network ports from 1 and error counters from the local port
    for (int unsigned n = 0; n < NumNetPorts; n++) begin
      if (flit_window && (flit_port == 5'(n + 1))) begin
        mapped    = 1'b1;
        read_data = apb_req_i.paddr[2] ? flit_out_q[n] : flit_in_q[n];
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (errors_window && (errors_port == 6'(p))) begin
        mapped    = 1'b1;
        read_data = errors_q[p];
      end
    end
  end

  // APB RESPONSE

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = rst_ni;
    apb_rsp_o.pslverr = access && !mapped;
    apb_rsp_o.prdata  = (access && !apb_req_i.pwrite && mapped) ? read_data : '0;
  end

  logic unused_inputs;
  assign unused_inputs = ^{apb_req_i.pwdata, apb_req_i.pstrb, status_i.label};

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Bus protocol
  logic setup;
  assign setup = apb_req_i.psel && !apb_req_i.penable;

  SetupBeforeAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  AccessAfterSetup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> apb_req_i.penable);

  AddressStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_req_i.paddr));

  DirectionStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_req_i.pwrite));

  logic  write_setup;
  data_t write_data;
  assign write_setup = setup && apb_req_i.pwrite;
  assign write_data  = apb_req_i.pwdata;

  WriteDataStable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_setup |=> $stable(write_data));

  ReadyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> apb_rsp_o.pready);

  ErrorOnlyInAccess :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> access);

  logic zero_data;
  assign zero_data = (apb_rsp_o.prdata == '0);

  ErrorZeroData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> zero_data);

  DataOnlyOnRead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(access && !apb_req_i.pwrite) |-> zero_data);

  // Address map written out by range, apart from the decoder
  logic [11:0] address;
  logic        listed;
  assign address = apb_req_i.paddr;
  assign listed = (address[1:0] == 2'b00) && ((address <= 12'h030) ||
      (address == 12'h040) || (address == 12'h044) ||
      ((address >= 12'h108) && (address < 12'h108 + 12'(8 * NumNetPorts))) ||
      ((address >= 12'h200) && (address <= 12'h200 + 12'(4 * NumNetPorts))));

  ErrorExactlyUnmapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access |-> (apb_rsp_o.pslverr == !listed));

  // Interrupt status, write one to clear
  logic               done_seen_q;
  logic [NumIrqs-1:0] source;
  logic [NumIrqs-1:0] cleared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_seen_q <= 1'b0;
    else done_seen_q <= status_i.removal_done;
  end

  assign source = {
    status_i.removal_done && !done_seen_q,
    status_i.record_drop,
    status_i.record_push,
    status_i.epoch_run
  };
  assign cleared = (write && (address == 12'h040)) ? apb_req_i.pwdata[NumIrqs-1:0] : '0;

  for (genvar i = 0; i < NumIrqs; i++) begin : g_irq_check
    StatusSets :
    assert property (@(posedge clk_i) disable iff (!rst_ni) source[i] |=> irq_status_q[i]);

    StatusClears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cleared[i] && !source[i] |=> !irq_status_q[i]);

    StatusHolds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        irq_status_q[i] && !cleared[i] |=> irq_status_q[i]);

    StatusStaysClear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !irq_status_q[i] && !source[i] |=> !irq_status_q[i]);
  end

  logic pending;
  assign pending = |(irq_status_q & irq_enable_q);

  IrqRises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending |=> irq_o);

  IrqFalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pending |=> !irq_o);

  // Commands to the reconfiguration controller
  logic [MaxNetPorts-1:0] override_seen_q;
  logic                   override_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) override_seen_q <= '0;
    else override_seen_q <= cmd_o.fault_override;
  end

  assign override_moved = (cmd_o.fault_override != override_seen_q);

  OverridePulseOnChange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.override_write == override_moved);

  logic popped;
  assign popped = write && (address == 12'h030);

  PopFollowsWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) popped |=> cmd_o.record_pop);

  PopOnlyAfterWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !popped |=> !cmd_o.record_pop);

  // Status from the reconfiguration controller
  OnePushOrDrop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(status_i.record_push && status_i.record_drop));

  EventPortInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_event |-> (status_i.event_port <= sr_port_t'(NumNetPorts)));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
