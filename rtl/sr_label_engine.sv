// Per-plane PN labels, sideband word exchange and neighbor word banks.
module sr_label_engine
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d,
    localparam int unsigned NumNetPorts = 2 * Cfg.NumDims
) (
    input logic clk_i,
    input logic rst_ni,

    input sr_coords_t node_i,
    input sr_coords_t extent_i,

    input  logic         [NumNetPorts-1:0] link_up_i,
    input  sr_sideband_t [NumNetPorts-1:0] sideband_i,
    output sr_sideband_t [NumNetPorts-1:0] sideband_o,

    input logic [NumNetPorts-1:0] override_i,
    input logic                   removal_i,

    // Epoch control
    input  sr_epoch_state_t epoch_i,
    input  logic            start_i,        // begin labeling epoch_i.target
    input  logic            run_i,          // shadow labels become active
    output logic            newer_valid_o,  // a neighbor advertises a newer epoch
    output sr_epoch_t       newer_epoch_o,
    output logic            stable_o,       // labels of epoch_i.target are stable

    output sr_sb_word_t                                own_word_o,
    output sr_sb_word_t [NumNetPorts-1:0]              neighbor_word_o,
    output logic        [NumNetPorts:0]                port_up_o,
    output logic        [ MaxSubnets-1:0][1:0]         label_o
);

  logic [NumNetPorts-1:0] neighbor_known_o;
  sr_epoch_t epoch_o;

  assign port_up_o     = {link_up_i & neighbor_known_o, 1'b1};
  assign label_o       = own_word_o.label;
  assign newer_valid_o = 1'b0;
  assign newer_epoch_o = '0;
  assign stable_o      = 1'b1;

  logic unused_control;
  assign unused_control = ^{node_i, extent_i, override_i, removal_i, epoch_i, start_i, run_i, epoch_o};

  localparam int unsigned NumDims = Cfg.NumDims;
  localparam int unsigned NumSubnets = 2 * (NumDims - 1);
  localparam int unsigned RefreshWidth = $clog2(Cfg.RefreshPeriod);
  localparam logic [RefreshWidth-1:0] RefreshLast = RefreshWidth'(Cfg.RefreshPeriod - 1);

  // OWN WORD

  // Without a label engine every label is safe, so a neighbor is usable exactly when its link is up
  logic [NumSubnets-1:0][3:0] own_usable;

  for (genvar s = 0; s < NumSubnets; s++) begin : g_own_usable
    localparam int unsigned Ld = plane_ld_dim(NumDims, 2'(s / 2));
    localparam int unsigned Hd = plane_hd_dim(NumDims, 2'(s / 2));

    assign own_usable[s] = {link_up_i[2*Hd+1], link_up_i[2*Hd], link_up_i[2*Ld+1], link_up_i[2*Ld]};
  end

  // Epoch 0, stability 0 and no removal until the label engine exists
  always_comb begin
    own_word_o = '0;
    own_word_o.label = {MaxSubnets{LabelSafe}};
    own_word_o.usable[NumSubnets-1:0] = own_usable;
    own_word_o.alive[NumNetPorts-1:0] = link_up_i;
  end

  assign epoch_o = own_word_o.epoch;

  // TRANSMIT

  logic        [RefreshWidth-1:0] refresh_q;
  logic                           refresh_due;
  logic        [ NumNetPorts-1:0] link_up_q;
  sr_sb_word_t                    own_word_q;
  logic                           own_changed;
  logic        [ NumNetPorts-1:0] send;

  assign refresh_due = refresh_q == RefreshLast;
  assign own_changed = own_word_o != own_word_q;
  assign send = link_up_i & (~link_up_q | {NumNetPorts{own_changed | refresh_due}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_q  <= '0;
      link_up_q  <= '0;
      own_word_q <= '0;
    end else begin
      refresh_q  <= refresh_due ? '0 : refresh_q + 1'b1;
      link_up_q  <= link_up_i;
      own_word_q <= own_word_o;
    end
  end

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_tx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sideband_o[n] <= '0;
      end else begin
        sideband_o[n].valid <= send[n];
        if (send[n]) begin
          sideband_o[n].word <= own_word_o;
        end
      end
    end
  end

  // RECEIVE

  // A word is taken only while the link is up, and the stored word is dropped when it goes down
  for (genvar n = 0; n < NumNetPorts; n++) begin : g_rx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        neighbor_word_o[n]  <= '0;
        neighbor_known_o[n] <= 1'b0;
      end else if (!link_up_i[n]) begin
        neighbor_word_o[n]  <= '0;
        neighbor_known_o[n] <= 1'b0;
      end else if (sideband_i[n].valid) begin
        neighbor_word_o[n]  <= sideband_i[n].word;
        neighbor_known_o[n] <= 1'b1;
      end
    end
  end

  // ASSERTIONS

`ifndef SYNTHESIS
  // A disable iff counts in Verilator lint as a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned GapWidth = RefreshWidth + 2;

  logic [NumNetPorts-1:0][GapWidth-1:0] gap_q;  // cycles since the last word sent on a live link

  for (genvar n = 0; n < NumNetPorts; n++) begin : g_assert
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_q[n] <= '0;
      end else if (!link_up_i[n] || sideband_o[n].valid) begin
        gap_q[n] <= '0;
      end else begin
        gap_q[n] <= gap_q[n] + 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) sideband_o[n].valid |-> $past(
        link_up_i[n]
    ));

    assert property (@(posedge clk_i) disable iff (!rst_ni) link_up_i[n] && !$past(
        link_up_i[n]
    ) |=> sideband_o[n].valid);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !link_up_i[n] |=> !neighbor_known_o[n]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gap_q[n] < GapWidth'(Cfg.RefreshPeriod));

    assert property (@(posedge clk_i) disable iff (!rst_ni) sideband_o[n].word.reserved == '0);
  end

  if (Cfg.RefreshPeriod < 2) begin : g_refresh_check
    $error("RefreshPeriod must be at least 2");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
