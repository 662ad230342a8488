`include "gct_assert.svh"

module gct_dup_row
  import gct_pkg::*;
#(
    // set when the neighbour's region number is below the row's own, so that the neighbour
    // wins a tie of layers and chi-square
    parameter bit NeighbourFirst = 1'b1,
    localparam int unsigned NumSlots = ThreadsPerLane,
    localparam int unsigned LayerCountW = $clog2(NumLayers + 1),
    localparam int unsigned TieW = TypeW + SeedIdxW,
    localparam int unsigned OrderW = LayerCountW + Chi2W + TieW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    load_i,
    input  logic                    neighbour_i,
    input  logic    [  ThreadW-1:0] slot_i,
    input  logic                    valid_i,
    input  logic    [   OrderW-1:0] order_i,
    input  logic    [NumLayers-1:0] hit_i,
    input  origin_t [NumLayers-1:0] origin_i,
    output logic    [ NumSlots-1:0] valid_o,
    output logic    [ NumSlots-1:0] removed_o,
    output logic    [ NumSlots-1:0] neighbour_removed_o
);

  // presented track
  logic                    new_load_q;
  logic                    new_neighbour_q;
  logic    [  ThreadW-1:0] new_slot_q;
  logic                    new_valid_q;
  logic    [   OrderW-1:0] new_order_q;
  logic    [NumLayers-1:0] new_hit_q;
  origin_t [NumLayers-1:0] new_origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_load_q      <= 1'b0;
      new_neighbour_q <= 1'b0;
    end else begin
      new_load_q      <= load_i;
      new_neighbour_q <= neighbour_i;
    end
  end

  always_ff @(posedge clk_i) begin
    new_slot_q  <= slot_i;
    new_valid_q <= valid_i;
    new_order_q <= order_i;
    new_hit_q   <= hit_i;
    for (int l = 0; l < NumLayers; l++) begin
      new_origin_q[l] <= hit_i[l] ? origin_i[l] : '0;
    end
  end

  // stored tracks of the row's own region
  logic    [NumSlots-1:0]                valid_q;
  logic    [NumSlots-1:0][   OrderW-1:0] order_q;
  logic    [NumSlots-1:0][NumLayers-1:0] hit_q;
  origin_t [NumSlots-1:0][NumLayers-1:0] origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (load_i) begin
      valid_q[slot_i] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumSlots; j++) begin
      if (load_i && 32'(slot_i) == j) begin
        order_q[j] <= order_i;
        hit_q[j]   <= hit_i;
        for (int l = 0; l < NumLayers; l++) begin
          origin_q[j][l] <= hit_i[l] ? origin_i[l] : '0;
        end
      end
    end
  end

  // presented track against the stored ones, where either side of a pair can lose
  logic [NumSlots-1:0] beats_stored;
  logic [NumSlots-1:0] beats_new;

  always_comb begin
    for (int j = 0; j < NumSlots; j++) begin
      logic one_shared;
      logic two_shared;
      logic pair;
      logic rank_less;
      logic rank_equal;
      logic tie_less;
      logic tie_equal;
      logic new_first;
      logic stored_first;
      one_shared = 1'b0;
      two_shared = 1'b0;
      for (int l = 0; l < NumLayers; l++) begin
        logic shared;
        shared = new_hit_q[l] && hit_q[j][l] && (new_origin_q[l] == origin_q[j][l]);
        two_shared |= one_shared && shared;
        one_shared |= shared;
      end
      pair = new_valid_q && valid_q[j] && (new_neighbour_q || 32'(new_slot_q) > j) && two_shared;

      rank_less = new_order_q[OrderW-1:TieW] < order_q[j][OrderW-1:TieW];
      rank_equal = new_order_q[OrderW-1:TieW] == order_q[j][OrderW-1:TieW];
      tie_less = new_order_q[TieW-1:0] < order_q[j][TieW-1:0];
      tie_equal = new_order_q[TieW-1:0] == order_q[j][TieW-1:0];
      if (new_neighbour_q) begin
        new_first = rank_less || (rank_equal && NeighbourFirst);
        stored_first = !rank_less && !(rank_equal && NeighbourFirst);
      end else begin
        new_first = rank_less || (rank_equal && tie_less);
        stored_first = !rank_less && !(rank_equal && (tie_less || tie_equal));
      end

      beats_stored[j] = pair && new_first;
      beats_new[j] = pair && stored_first;
    end
  end

  logic                pair_load_q;
  logic                pair_neighbour_q;
  logic [ ThreadW-1:0] pair_slot_q;
  logic [NumSlots-1:0] beats_stored_q;
  logic [NumSlots-1:0] beats_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_load_q      <= 1'b0;
      pair_neighbour_q <= 1'b0;
    end else begin
      pair_load_q      <= new_load_q;
      pair_neighbour_q <= new_neighbour_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_slot_q    <= new_slot_q;
    beats_stored_q <= beats_stored;
    beats_new_q    <= beats_new;
  end

  // removal flags of the own tracks and of the neighbour's
  logic [NumSlots-1:0] removed_q;
  logic [NumSlots-1:0] neighbour_removed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      removed_q <= '0;
    end else if (clear_i) begin
      removed_q <= '0;
    end else if (pair_load_q || pair_neighbour_q) begin
      for (int j = 0; j < NumSlots; j++) begin
        if (beats_stored_q[j]) begin
          removed_q[j] <= 1'b1;
        end
        if (pair_load_q && 32'(pair_slot_q) == j && |beats_new_q) begin
          removed_q[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neighbour_removed_q <= '0;
    end else if (clear_i) begin
      neighbour_removed_q <= '0;
    end else if (pair_neighbour_q && |beats_new_q) begin
      neighbour_removed_q[pair_slot_q] <= 1'b1;
    end
  end

  assign valid_o             = valid_q;
  assign removed_o           = removed_q;
  assign neighbour_removed_o = neighbour_removed_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(two_or_more_slots, NumSlots >= 2)
  `GCT_ASSERT(load_in_range, load_i || neighbour_i |-> 32'(slot_i) < NumSlots)
  `GCT_ASSERT(one_pass_at_a_time, !(load_i && neighbour_i))
  `GCT_ASSERT(slots_in_order, load_i && |slot_i |-> new_load_q && slot_i == new_slot_q + 1'b1)
  `GCT_ASSERT(neighbour_slots_in_order,
              neighbour_i && |slot_i |-> new_neighbour_q && slot_i == new_slot_q + 1'b1)
  `GCT_ASSERT(neighbour_after_own,
              neighbour_i && slot_i == '0 |-> new_load_q && 32'(new_slot_q) == NumSlots - 1)
  `GCT_ASSERT(clear_while_idle,
              clear_i |-> !load_i && !neighbour_i && !new_load_q && !new_neighbour_q)
  `GCT_ASSERT(clear_after_pairs, clear_i |-> !pair_load_q && !pair_neighbour_q)
  `GCT_ASSERT(removed_is_valid, (removed_q & ~valid_q) == '0)
  `GCT_ASSERT(pair_slot_in_range, pair_load_q || pair_neighbour_q |-> 32'(pair_slot_q) < NumSlots)
  // verilator lint_on SYNCASYNCNET

endmodule
