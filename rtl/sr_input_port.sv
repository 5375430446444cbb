// Network input port: pin register, shared buffer, credit return and credit-init.
module sr_input_port
  import sr_pkg::*;
#(
    parameter  sr_cfg_t     Cfg         = SrCfg3d,
    parameter  sr_port_t    PortIndex   = sr_port_t'(1),
    parameter  type         flit_t      = sr_flit_t,
    parameter  type         credit_t    = sr_credit_t,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims,
    localparam int unsigned NumPorts    = NumNetPorts + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic    link_up_i,
    input  flit_t   flit_i,
    output credit_t credit_o,

    input sr_sb_word_t                       own_word_i,
    input sr_sb_word_t     [NumNetPorts-1:0] neighbor_word_i,
    input logic            [   NumPorts-1:0] port_up_i,
    input sr_epoch_state_t                   epoch_i,

    input logic [NumPorts-1:0][NumVcs-1:0] ovc_free_i,
    input logic [NumPorts-1:0][NumVcs-1:0] ovc_credit_i,

    output sr_va_req_t   [NumVcs-1:0] va_req_o,
    input  sr_va_grant_t [NumVcs-1:0] va_grant_i,
    output sr_sa_req_t   [NumVcs-1:0] sa_req_o,
    input  sr_st_grant_t              st_grant_i,
    output sr_flit_t                  st_flit_o,

    output logic           [NumVcs-1:0] drain_o,
    output logic                        empty_o,
    output sr_record_req_t              record_o,
    input  logic                        record_ready_i
);

  localparam int unsigned CountWidth = $clog2(Cfg.BufDepth + 1);
  localparam int unsigned Reserved = Cfg.ReservedPerVc;
  localparam int unsigned PoolSize = Cfg.BufDepth - NumVcs * Cfg.ReservedPerVc;

  // PIN REGISTER AND BUFFER

  sr_flit_t link_flit;

  // Nothing is taken from the link while it is down
  always_comb begin
    link_flit.valid  = flit_i.valid && link_up_i;
    link_flit.vc     = flit_i.vc;
    link_flit.head   = flit_i.head;
    link_flit.tail   = flit_i.tail;
    link_flit.poison = flit_i.poison;
    link_flit.data   = flit_i.data;
  end

  logic [ NumVcs-1:0]                 stage_valid;
  logic [ NumVcs-1:0][CountWidth-1:0] held;
  logic                               slot_release;
  logic [VcWidth-1:0]                 slot_release_vc;
  logic [ NumVcs-1:0]                 poison;  // poisoned tail or its record pending

  sr_input_buffer #(
      .Cfg      (Cfg),
      .PortIndex(PortIndex)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_i         (node_i),
      .extent_i       (extent_i),
      .own_word_i     (own_word_i),
      .neighbor_word_i(neighbor_word_i),
      .port_up_i      (port_up_i),
      .epoch_i        (epoch_i),
      .ovc_free_i     (ovc_free_i),
      .ovc_credit_i   (ovc_credit_i),
      .link_up_i      (link_up_i),
      .flit_i         (link_flit),
      .stage_valid_o  (stage_valid),
      .held_o         (held),
      .release_o      (slot_release),
      .release_vc_o   (slot_release_vc),
      .va_req_o       (va_req_o),
      .va_grant_i     (va_grant_i),
      .sa_req_o       (sa_req_o),
      .st_grant_i     (st_grant_i),
      .st_flit_o      (st_flit_o),
      .drain_o        (drain_o),
      .empty_o        (empty_o),
      .poison_o       (poison),
      .record_o       (record_o),
      .record_ready_i (record_ready_i)
  );

  // CREDIT-INIT CONDITIONS

  logic [NumVcs-1:0] vc_empty;
  logic [NumVcs-1:0] vc_reserved_only;  // no flit of the VC in the pool
  logic [NumVcs-1:0] to_pool;
  logic [NumVcs-1:0] arrived_q;  // a flit arrived since the link came up
  logic [NumVcs-1:0] return_q;  // the VC was empty since the link came up
  logic              pool_used_q;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      vc_empty[v] = (held[v] == '0) && !stage_valid[v] && !poison[v];
      vc_reserved_only[v] = int'(held[v]) + int'(stage_valid[v]) <= Reserved;
      to_pool[v] = stage_valid[v] && (int'(held[v]) >= Reserved);
    end
  end

  // Flits left from before the link came up return no credit, because the sender
  // cleared its counts and waits for the VC's init before it sends again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q   <= '0;
      return_q    <= '0;
      pool_used_q <= 1'b0;
    end else if (!link_up_i) begin
      arrived_q   <= '0;
      return_q    <= '0;
      pool_used_q <= 1'b0;
    end else begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (link_flit.valid && (link_flit.vc == VcWidth'(v))) arrived_q[v] <= 1'b1;
      end
      return_q <= return_q | vc_empty;
      if (|to_pool) pool_used_q <= 1'b1;
    end
  end

  // CREDIT REGISTER

  sr_credit_t credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q.valid <= link_up_i && slot_release && return_q[slot_release_vc];
      credit_q.vc    <= slot_release_vc;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        credit_q.init[v] <= link_up_i && vc_empty[v] && !arrived_q[v];
      end
      credit_q.init[NumVcs] <= link_up_i && (&vc_reserved_only) && !pool_used_q;
    end
  end

  always_comb begin
    credit_o       = '0;
    credit_o.valid = credit_q.valid;
    credit_o.vc    = credit_q.vc;
    credit_o.init  = credit_q.init;
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  int unsigned pool_in_use;

  always_comb begin
    pool_in_use = 0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (int'(held[v]) > Reserved) pool_in_use += int'(held[v]) - Reserved;
    end
  end

  logic [NumVcs-1:0] vc_init_q;

  assign vc_init_q = credit_q.init[NumVcs-1:0];

  PoolNeverOverrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_in_use <= PoolSize);

  InitOnlyWhileUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i |=> credit_q.init == '0);

  // A VC that returns a credit holds a flit, so it is not offered init in that cycle
  InitVcEmpty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_q.valid |-> vc_init_q[credit_q.vc] == 1'b0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
