// Fault corner cases of the mesh scenarios, each counted from the pins when it happens.
module sr_cover_mesh
  import sr_pkg::*;
#(
    parameter int unsigned NumDims = 3,
    parameter int unsigned Radix = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input sr_flit_t       [2*NumDims-1:0] flit_out_i    [Radix**NumDims],
    input logic           [2*NumDims-1:0] link_up_i     [Radix**NumDims],
    input logic           [1:0]           inject_valid_i[Radix**NumDims],
    input logic           [1:0]           inject_ready_i[Radix**NumDims],
    input sr_local_flit_t [1:0]           inject_flit_i [Radix**NumDims],
    input logic           [1:0]           eject_valid_i [Radix**NumDims],
    input logic           [1:0]           eject_ready_i [Radix**NumDims],
    input sr_local_flit_t [1:0]           eject_flit_i  [Radix**NumDims],
    input logic                           epoch_change_i[Radix**NumDims]
);

  localparam int unsigned NumNodes = Radix ** NumDims;
  localparam int unsigned NumNetPorts = 2 * NumDims;
  localparam int unsigned IdWidth = 32;  // packet id above the header, as the NI models write it

  function automatic int unsigned coord(int unsigned node, int unsigned dim);
    return (node / (Radix ** dim)) % Radix;
  endfunction

  function automatic int unsigned node_of(sr_coords_t coords);
    int unsigned node;
    node = 0;
    for (int unsigned d = 0; d < NumDims; d++) node += int'(coords[d]) * Radix ** d;
    return node;
  endfunction

  function automatic bit port_exists(int unsigned node, int unsigned index);
    if (index % 2 == 0) return coord(node, index / 2) + 1 < Radix;
    return coord(node, index / 2) > 0;
  endfunction

  function automatic int unsigned neighbor(int unsigned node, int unsigned index);
    return (index % 2 == 0) ? node + Radix ** (index / 2) : node - Radix ** (index / 2);
  endfunction

  // Coordinates on a mesh face, NumDims for a corner and NumDims - 1 on an edge
  function automatic int unsigned on_faces(int unsigned node);
    int unsigned count;
    count = 0;
    for (int unsigned d = 0; d < NumDims; d++)
      if (coord(node, d) == 0 || coord(node, d) == Radix - 1) count++;
    return count;
  endfunction

  function automatic int unsigned distance(sr_coords_t a, sr_coords_t b);
    int unsigned sum;
    sum = 0;
    for (int unsigned d = 0; d < NumDims; d++) sum += (a[d] > b[d]) ? a[d] - b[d] : b[d] - a[d];
    return sum;
  endfunction

  // PACKET AND LINK STATE

  longint      now;
  int unsigned hops       [int unsigned];  // network hops of each packet's head so far
  longint      injected   [int unsigned];
  longint      change_rise[NumNodes];  // last rise of epoch_change_o, -1 before the first
  logic        change_q   [NumNodes];
  logic        [NumNetPorts-1:0] up_q [NumNodes];
  bit          worm_open  [NumNodes][NumNetPorts][NumVcs];
  int unsigned worm_id    [NumNodes][NumNetPorts][NumVcs];
  int unsigned worm_hop   [NumNodes][NumNetPorts][NumVcs];  // head's hop count on this link
  bit          node_down_q[NumNodes];

  // One-cycle events
  logic two_hops_past;
  logic next_to_destination;
  logic corner_link;
  logic edge_link;
  logic corner_node;
  logic adjacent_nodes;
  logic ordered_across;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now                 <= 0;
      two_hops_past       <= 1'b0;
      next_to_destination <= 1'b0;
      corner_link         <= 1'b0;
      edge_link           <= 1'b0;
      corner_node         <= 1'b0;
      adjacent_nodes      <= 1'b0;
      ordered_across      <= 1'b0;
      for (int unsigned n = 0; n < NumNodes; n++) begin
        change_q[n]    <= 1'b0;
        change_rise[n] <= -1;
        up_q[n]        <= '0;
        node_down_q[n] <= 1'b0;
        for (int unsigned p = 0; p < NumNetPorts; p++)
          for (int unsigned v = 0; v < NumVcs; v++) worm_open[n][p][v] <= 1'b0;
      end
    end else begin
      logic        hit_two_hops;
      logic        hit_destination;
      logic        hit_corner_link;
      logic        hit_edge_link;
      logic        hit_corner_node;
      logic        hit_adjacent;
      logic        hit_ordered;
      bit          fell_node[NumNodes];
      int unsigned fell_count;

      hit_two_hops    = 1'b0;
      hit_destination = 1'b0;
      hit_corner_link = 1'b0;
      hit_edge_link   = 1'b0;
      hit_corner_node = 1'b0;
      hit_adjacent    = 1'b0;
      hit_ordered     = 1'b0;
      fell_count      = 0;
      now <= now + 1;

      // Link falls, before this cycle's flits
      for (int unsigned n = 0; n < NumNodes; n++) begin
        bit down;
        down = 1'b1;
        for (int unsigned p = 0; p < NumNetPorts; p++) begin
          if (!port_exists(n, p)) continue;
          if (link_up_i[n][p]) down = 1'b0;
          if (up_q[n][p] && !link_up_i[n][p]) begin
            int unsigned far;
            far = neighbor(n, p);
            if (on_faces(n) == NumDims || on_faces(far) == NumDims) hit_corner_link = 1'b1;
            if (on_faces(n) + 1 >= NumDims && on_faces(far) + 1 >= NumDims) hit_edge_link = 1'b1;
            for (int unsigned v = 0; v < NumVcs; v++)
              if (worm_open[n][p][v] && hops.exists(worm_id[n][p][v]) &&
                  hops[worm_id[n][p][v]] >= worm_hop[n][p][v] + 2)
                hit_two_hops = 1'b1;
          end
        end
        fell_node[n] = down && !node_down_q[n] && up_q[n] != '0;
        if (fell_node[n]) begin
          fell_count++;
          if (on_faces(n) == NumDims) hit_corner_node = 1'b1;
        end
        node_down_q[n] <= down;
        up_q[n] <= link_up_i[n];
      end

      // A whole-mesh drop is a reset, not a fault of two nodes
      if (fell_count >= 2 && fell_count <= NumNodes / 2)
        for (int unsigned n = 0; n < NumNodes; n++)
          for (int unsigned p = 0; p < NumNetPorts; p++)
            if (fell_node[n] && port_exists(n, p) && fell_node[neighbor(n, p)]) hit_adjacent = 1'b1;

      // Heads on the links
      for (int unsigned n = 0; n < NumNodes; n++)
        for (int unsigned p = 0; p < NumNetPorts; p++) begin
          sr_flit_t flit;
          flit = flit_out_i[n][p];
          if (!flit.valid || !link_up_i[n][p]) continue;
          if (flit.head) begin
            int unsigned id;
            id = flit.data[HeaderWidth+:IdWidth];
            hops[id] = hops.exists(id) ? hops[id] + 1 : 1;
            worm_open[n][p][flit.vc] <= !flit.tail;
            worm_id[n][p][flit.vc]   <= id;
            worm_hop[n][p][flit.vc]  <= hops[id];
          end else if (flit.tail) begin
            worm_open[n][p][flit.vc] <= 1'b0;
          end
        end

      // Epoch changes, injection and delivery
      for (int unsigned n = 0; n < NumNodes; n++) begin
        change_q[n] <= epoch_change_i[n];
        if (epoch_change_i[n] && !change_q[n]) change_rise[n] <= now;
        for (int unsigned c = 0; c < 2; c++) begin
          if (inject_valid_i[n][c] && inject_ready_i[n][c] && inject_flit_i[n][c].head) begin
            sr_header_t header;
            header = sr_header_t'(inject_flit_i[n][c].data[HeaderWidth-1:0]);
            if (header.ordered) injected[inject_flit_i[n][c].data[HeaderWidth+:IdWidth]] = now;
          end
          if (eject_valid_i[n][c] && eject_ready_i[n][c] && eject_flit_i[n][c].head) begin
            sr_header_t  header;
            int unsigned id;
            bit          dead_link;
            header = sr_header_t'(eject_flit_i[n][c].data[HeaderWidth-1:0]);
            id = eject_flit_i[n][c].data[HeaderWidth+:IdWidth];
            dead_link = 1'b0;
            for (int unsigned p = 0; p < NumNetPorts; p++)
              if (port_exists(n, p) && !link_up_i[n][p]) dead_link = 1'b1;
            if (dead_link && hops.exists(id) && hops[id] > distance(header.src, header.dst))
              hit_destination = 1'b1;
            if (header.ordered && injected.exists(id) &&
                change_rise[node_of(header.src)] > injected[id])
              hit_ordered = 1'b1;
            hops.delete(id);
            injected.delete(id);
          end
        end
      end

      two_hops_past       <= hit_two_hops;
      next_to_destination <= hit_destination;
      corner_link         <= hit_corner_link;
      edge_link           <= hit_edge_link;
      corner_node         <= hit_corner_node;
      adjacent_nodes      <= hit_adjacent;
      ordered_across      <= hit_ordered;
    end
  end

  // COVER POINTS

  HeaderTwoHopsPast : cover property (@(posedge clk_i) disable iff (!rst_ni) two_hops_past);
  DeroutedBesideDeadLink : cover property (@(posedge clk_i) disable iff (!rst_ni)
      next_to_destination);
  LinkDownAtCorner : cover property (@(posedge clk_i) disable iff (!rst_ni) corner_link);
  LinkDownAlongEdge : cover property (@(posedge clk_i) disable iff (!rst_ni) edge_link);
  CornerNodeFails : cover property (@(posedge clk_i) disable iff (!rst_ni) corner_node);
  AdjacentNodesFail : cover property (@(posedge clk_i) disable iff (!rst_ni) adjacent_nodes);
  OrderedAcrossEpochChange : cover property (@(posedge clk_i) disable iff (!rst_ni)
      ordered_across);

endmodule

bind tb_mesh sr_cover_mesh #(
    .NumDims(NumDims),
    .Radix  (Radix)
) u_cover_mesh (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flit_out_i    (flit_out),
    .link_up_i     (link_up),
    .inject_valid_i(inject_valid),
    .inject_ready_i(inject_ready),
    .inject_flit_i (inject_flit),
    .eject_valid_i (eject_valid),
    .eject_ready_i (eject_ready),
    .eject_flit_i  (eject_flit),
    .epoch_change_i(epoch_change)
);
