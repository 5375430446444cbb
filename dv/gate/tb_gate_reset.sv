// Synthesized 3D router started from X, checked for known control outputs out of reset.
`timescale 1ns / 10ps
module tb_gate_reset;

  localparam int NetPorts = 6;
  localparam int Classes = 2;
  localparam int FlitWidth = 134;  // valid, vc, head, tail, poison, data
  localparam int CreditWidth = 8;  // valid, vc, init
  localparam int SidebandWidth = 65;  // valid, word
  localparam int LocalFlitWidth = 131;
  localparam int CoordsWidth = 16;
  localparam int ApbReqWidth = 51;
  localparam int ApbRspWidth = 34;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 64;
  localparam int LinkUpCycle = 16;

  logic clk;
  logic rst_n;
  logic [CoordsWidth-1:0] node;
  logic [CoordsWidth-1:0] extent;
  logic [NetPorts-1:0] link_up;
  logic [NetPorts*FlitWidth-1:0] flit_in;
  wire [NetPorts*FlitWidth-1:0] flit_out;
  logic [NetPorts*CreditWidth-1:0] credit_in;
  wire [NetPorts*CreditWidth-1:0] credit_out;
  logic [NetPorts*SidebandWidth-1:0] sideband_in;
  wire [NetPorts*SidebandWidth-1:0] sideband_out;
  logic [Classes-1:0] inject_valid;
  wire [Classes-1:0] inject_ready;
  logic [Classes*LocalFlitWidth-1:0] inject_flit;
  wire [Classes-1:0] eject_valid;
  logic [Classes-1:0] eject_ready;
  wire [Classes*LocalFlitWidth-1:0] eject_flit;
  wire epoch_change;
  logic [ApbReqWidth-1:0] apb_req;
  wire [ApbRspWidth-1:0] apb_rsp;
  wire irq;

  sr_router_3d_gate u_router (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .node_i        (node),
      .extent_i      (extent),
      .link_up_i     (link_up),
      .flit_i        (flit_in),
      .flit_o        (flit_out),
      .credit_i      (credit_in),
      .credit_o      (credit_out),
      .sideband_i    (sideband_in),
      .sideband_o    (sideband_out),
      .inject_valid_i(inject_valid),
      .inject_ready_o(inject_ready),
      .inject_flit_i (inject_flit),
      .eject_valid_o (eject_valid),
      .eject_ready_i (eject_ready),
      .eject_flit_o  (eject_flit),
      .epoch_change_o(epoch_change),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .irq_o         (irq)
  );

  // CONTROL OUTPUTS
  // Valid is the top bit of each packed port element
  function automatic logic [63:0] control_outputs();
    logic [63:0] bits;
    bits = '0;
    for (int p = 0; p < NetPorts; p++) begin
      bits[p] = flit_out[(p+1)*FlitWidth-1];
      bits[8+p] = credit_out[(p+1)*CreditWidth-1];
      bits[16+p] = sideband_out[(p+1)*SidebandWidth-1];
    end
    bits[25:24] = inject_ready;
    bits[27:26] = eject_valid;
    bits[28] = irq;
    bits[29] = epoch_change;
    bits[31:30] = apb_rsp[1:0];  // pready, pslverr
    return bits;
  endfunction

  localparam logic [63:0] ControlMask = 64'h0000_0000_FF3F_3F3F;

  function automatic string control_name(int bit_index);
    if (bit_index < 8) return $sformatf("flit_o[%0d].valid", bit_index);
    if (bit_index < 16) return $sformatf("credit_o[%0d].valid", bit_index - 8);
    if (bit_index < 24) return $sformatf("sideband_o[%0d].valid", bit_index - 16);
    case (bit_index)
      24, 25: return $sformatf("inject_ready_o[%0d]", bit_index - 24);
      26, 27: return $sformatf("eject_valid_o[%0d]", bit_index - 26);
      28: return "irq_o";
      29: return "epoch_change_o";
      30: return "apb_rsp_o.pslverr";
      default: return "apb_rsp_o.pready";
    endcase
  endfunction

  int errors = 0;
  int cycle = 0;

  always #1 clk = ~clk;

  // Every register starts at X: no initial value is given to the netlist
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    node = {4'd0, 4'd1, 4'd1, 4'd1};
    extent = {4'd0, 4'd3, 4'd3, 4'd3};
    link_up = '0;
    flit_in = '0;
    credit_in = '0;
    sideband_in = '0;
    inject_valid = '0;
    inject_flit = '0;
    eject_ready = '1;
    apb_req = '0;
  end

  always @(posedge clk) begin
    logic [63:0] outputs;
    cycle <= cycle + 1;
    if (cycle == ResetCycles) rst_n <= 1'b1;
    if (cycle == ResetCycles + LinkUpCycle) link_up <= '1;

    // Checked from the last reset cycle on, a cycle after the flops were cleared
    outputs = control_outputs();
    if (cycle >= ResetCycles - 1) begin
      for (int b = 0; b < 64; b++) begin
        if (ControlMask[b] && (outputs[b] !== 1'b0) && (outputs[b] !== 1'b1)) begin
          if (errors < 20) $display("cycle %0d: %s is %b", cycle, control_name(b), outputs[b]);
          errors++;
        end
      end
    end

    if (cycle == ResetCycles + CheckCycles) begin
      if (errors == 0) $display("TEST PASS gate_reset: every control output known from cycle %0d to %0d",
                                ResetCycles - 1, cycle);
      else $display("TEST FAIL gate_reset: %0d unknown control output values", errors);
      $finish;
    end
  end

endmodule
