`include "gct_assert.svh"

module gct_admit_lane
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic    [NumTypes-1:0][FitQuotaW-1:0] quota_i,
    input  logic    [         1:0]                page_i,
    input  logic                                  cand_valid_i,
    input  logic    [   TypeW-1:0]                cand_type_i,
    input  cand_t                                 cand_i,
    input  logic                                  fill_valid_i,
    input  logic    [ ThreadW-1:0]                fill_slot_i,
    output fit_wr_t                               fit_wr_o,
    output logic    [  CountW-1:0]                guest_o,
    output logic    [  CountW-1:0]                merge_o,
    output logic    [NumTypes-1:0][   SeedIdxW:0] trunc_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned TableCountW = $clog2(NumSlots + 1);
  localparam int unsigned SlotSumW = ThreadW + TypeW;

  typedef struct packed {
    logic [NumLayers-1:0] hit;
    origin_t [NumLayers-1:0] origin;
  } merge_key_t;

  // input register
  logic              in_valid_q;
  logic  [TypeW-1:0] in_type_q;
  cand_t             in_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_type_q  <= '0;
    end else begin
      in_valid_q <= cand_valid_i;
      in_type_q  <= cand_type_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_cand_q <= cand_i;
  end

  // guest test and merge compare
  merge_key_t                   in_key;
  logic                         in_guest;
  logic       [   NumSlots-1:0] in_match;
  logic                         in_eq_prev;

  merge_key_t [   NumSlots-1:0] table_key_q;
  logic       [   NumSlots-1:0] table_valid_q;
  logic       [TableCountW-1:0] table_count_q;

  logic                         s1_valid_q;
  logic       [      TypeW-1:0] s1_type_q;
  logic                         s1_guest_q;
  logic                         s1_match_q;
  logic                         s1_eq_prev_q;
  merge_key_t                   s1_key_q;
  cand_t                        s1_cand_q;

  always_comb begin
    in_key.hit = in_cand_q.hit;
    for (int l = 0; l < NumLayers; l++) begin
      in_key.origin[l] = in_cand_q.hit[l] ? in_cand_q.stub[l].origin : '0;
    end
    in_guest = 1'b0;
    for (int l = NumLayers - 1; l >= 0; l--) begin
      if (in_cand_q.hit[l]) begin
        in_guest = !in_cand_q.stub[l].primary;
      end
    end
    for (int i = 0; i < NumSlots; i++) begin
      in_match[i] = table_valid_q[i] && (table_key_q[i] == in_key);
    end
    in_eq_prev = s1_valid_q && (s1_key_q == in_key);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_q && in_cand_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_type_q    <= in_type_q;
    s1_guest_q   <= in_guest;
    s1_match_q   <= |in_match;
    s1_eq_prev_q <= in_eq_prev;
    s1_key_q     <= in_key;
    s1_cand_q    <= in_cand_q;
  end

  // decision
  logic [NumTypes-1:0][FitQuotaW-1:0] remain_q;
  logic [NumTypes-1:0][ SlotSumW-1:0] next_slot_q;
  logic [NumSlots-1:0]                filled_q;
  logic                               admit_prev_q;
  logic [  CountW-1:0]                guest_q;
  logic [  CountW-1:0]                merge_q;
  logic [NumTypes-1:0][   SeedIdxW:0] trunc_q;

  logic                               type_open;
  logic [SlotSumW-1:0]                type_slot;
  logic                               merged;
  logic                               admit;
  logic                               fill_write;

  always_comb begin
    type_open = 1'b0;
    type_slot = '0;
    for (int s = 0; s < NumTypes; s++) begin
      if (32'(s1_type_q) == s) begin
        type_open = (remain_q[s] != '0) && (32'(next_slot_q[s]) < NumSlots);
        type_slot = next_slot_q[s];
      end
    end
    // the candidate just ahead was not yet in the table at the compare, so the direct compare
    // with it stands in once it is admitted
    merged = s1_match_q || (s1_eq_prev_q && admit_prev_q);
    admit = s1_valid_q && !s1_guest_q && !merged && type_open;
    fill_write = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (32'(fill_slot_i) == i) begin
        fill_write = fill_valid_i && !filled_q[i];
      end
    end
  end

  // first slot of every type
  logic [NumTypes-1:0][SlotSumW-1:0] base;

  always_comb begin
    logic [SlotSumW-1:0] sum;
    sum = '0;
    for (int s = 0; s < NumTypes; s++) begin
      base[s] = sum;
      sum += SlotSumW'(quota_i[s]);
    end
  end

  // per-event state and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q      <= '0;
      next_slot_q   <= '0;
      filled_q      <= '0;
      table_valid_q <= '0;
      table_count_q <= '0;
      admit_prev_q  <= 1'b0;
      guest_q       <= '0;
      merge_q       <= '0;
      trunc_q       <= '0;
    end else if (clear_i) begin
      remain_q      <= quota_i;
      next_slot_q   <= base;
      filled_q      <= '0;
      table_valid_q <= '0;
      table_count_q <= '0;
      admit_prev_q  <= 1'b0;
      guest_q       <= '0;
      merge_q       <= '0;
      trunc_q       <= '0;
    end else begin
      admit_prev_q <= admit;
      if (admit) begin
        for (int s = 0; s < NumTypes; s++) begin
          if (32'(s1_type_q) == s) begin
            remain_q[s]    <= remain_q[s] - 1'b1;
            next_slot_q[s] <= next_slot_q[s] + 1'b1;
          end
        end
        for (int i = 0; i < NumSlots; i++) begin
          if (32'(type_slot) == i) begin
            filled_q[i] <= 1'b1;
          end
          if (32'(table_count_q) == i) begin
            table_valid_q[i] <= 1'b1;
          end
        end
        table_count_q <= table_count_q + 1'b1;
      end
      if (s1_valid_q && s1_guest_q) begin
        guest_q <= guest_q + 1'b1;
      end
      if (s1_valid_q && !s1_guest_q && merged) begin
        merge_q <= merge_q + 1'b1;
      end
      if (s1_valid_q && !s1_guest_q && !merged && !type_open) begin
        for (int s = 0; s < NumTypes; s++) begin
          if (32'(s1_type_q) == s) begin
            trunc_q[s] <= trunc_q[s] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumSlots; i++) begin
      if (admit && 32'(table_count_q) == i) begin
        table_key_q[i] <= s1_key_q;
      end
    end
  end

  // fit input write, an admitted candidate or an empty slot
  logic                wr_en_q;
  logic  [        1:0] wr_page_q;
  logic  [ThreadW-1:0] wr_slot_q;
  cand_t               wr_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_page_q <= '0;
      wr_slot_q <= '0;
    end else begin
      wr_en_q   <= admit || fill_write;
      wr_page_q <= page_i;
      wr_slot_q <= admit ? ThreadW'(type_slot) : fill_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_cand_q <= admit ? s1_cand_q : '0;
  end

  assign fit_wr_o = '{en: wr_en_q, page: wr_page_q, slot: wr_slot_q, cand: wr_cand_q};
  assign guest_o  = guest_q;
  assign merge_o  = merge_q;
  assign trunc_o  = trunc_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT(fill_after_decisions, !(admit && fill_valid_i))
  `GCT_ASSERT(slot_in_range, wr_en_q |-> 32'(wr_slot_q) < NumSlots)
  `GCT_ASSERT(table_in_range, 32'(table_count_q) <= NumSlots)
  `GCT_ASSERT(clear_while_idle, clear_i |-> !s1_valid_q && !in_valid_q)
  // verilator lint_on SYNCASYNCNET

endmodule
