// Link falls seen at a network output port, by the flit on the pins or on the wire.
module sr_cover_link
  import sr_pkg::*;
#(
    parameter sr_cfg_t Cfg = SrCfg3d
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     link_up_i,
    input sr_flit_t flit_o
);

  localparam int unsigned WireWidth = $clog2(Cfg.LinkLatency + 1);

  logic                 up_q;
  logic                 fall;
  logic [WireWidth-1:0] since_sent_q;  // cycles since the last flit went out, saturating
  logic                 on_wire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q         <= 1'b0;
      since_sent_q <= WireWidth'(Cfg.LinkLatency);
    end else begin
      up_q <= link_up_i;
      if (flit_o.valid && link_up_i) since_sent_q <= '0;
      else if (since_sent_q != WireWidth'(Cfg.LinkLatency)) since_sent_q <= since_sent_q + 1'b1;
    end
  end

  // A flit on the pins in the cycle the link falls is not sent
  assign fall    = up_q && !link_up_i;
  assign on_wire = since_sent_q < WireWidth'(Cfg.LinkLatency);

  LinkDownHead : cover property (@(posedge clk_i) disable iff (!rst_ni)
      fall && flit_o.valid && flit_o.head && !flit_o.tail);
  LinkDownBody : cover property (@(posedge clk_i) disable iff (!rst_ni)
      fall && flit_o.valid && !flit_o.head && !flit_o.tail);
  LinkDownTail : cover property (@(posedge clk_i) disable iff (!rst_ni)
      fall && flit_o.valid && !flit_o.head && flit_o.tail);
  LinkDownSingle : cover property (@(posedge clk_i) disable iff (!rst_ni)
      fall && flit_o.valid && flit_o.head && flit_o.tail);
  LinkDownOnWire : cover property (@(posedge clk_i) disable iff (!rst_ni)
      fall && on_wire);

endmodule

bind sr_output_port sr_cover_link #(
    .Cfg(Cfg)
) u_cover_link (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .link_up_i(link_up_i),
    .flit_o   (flit_o)
);
