`include "gct_assert.svh"

module gct_admit_lane
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes,
    // cand5_t and fit5_wr_t in the displaced build, as the struct or a vector of its width
    parameter type cand_in_t = cand_t,
    parameter type fit_in_t = fit_wr_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    input  logic     [    NumTypes-1:0][FitQuotaW-1:0] quota_i,
    input  logic     [             1:0]                page_i,
    input  logic                                       row_valid_i,
    input  logic     [       TypeW-1:0]                row_type_i,
    input  cand_in_t [SeedsPerPass-1:0]                row_i,
    input  logic                                       fill_valid_i,
    input  logic     [     ThreadW-1:0]                fill_slot_i,
    output fit_in_t                                    fit_wr_o,
    output logic     [ AdmitCountW-1:0]                guest_o,
    output logic     [ AdmitCountW-1:0]                merge_o,
    output logic     [    NumTypes-1:0][   SeedIdxW:0] trunc_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned Seeds = SeedsPerPass;
  localparam int unsigned SlotSumW = ThreadW + TypeW;
  localparam int unsigned RowCountW = $clog2(Seeds + 1);
  localparam bit FitD0 = $bits(cand_in_t) == $bits(cand5_t);

  typedef struct packed {
    logic [NumLayers-1:0] hit;
    origin_t [NumLayers-1:0] origin;
  } merge_key_t;

  function automatic merge_key_t key_of(logic [NumLayers-1:0] hit, stub_t [NumLayers-1:0] stub);
    merge_key_t key;
    key.hit = hit;
    for (int l = 0; l < NumLayers; l++) begin
      key.origin[l] = hit[l] ? stub[l].origin : '0;
    end
    return key;
  endfunction

  function automatic logic has_primary(logic [NumLayers-1:0] hit, stub_t [NumLayers-1:0] stub);
    logic own;
    own = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      own = own || (hit[l] && stub[l].primary);
    end
    return own;
  endfunction

  // Quotas of the event, then the first slot of every type and its quota cut to the slots left.
  // A quota sum above the lane would otherwise admit past the last slot.
  logic [NumTypes-1:0][FitQuotaW-1:0] quota_q;
  logic                               load_q;
  logic [NumTypes-1:0][FitQuotaW-1:0] remain_init;
  logic [NumTypes-1:0][  ThreadW-1:0] base;
  logic [NumTypes-1:0][FitQuotaW-1:0] type_remain_q;
  logic [NumTypes-1:0][  ThreadW-1:0] type_slot_q;

  always_comb begin
    logic [SlotSumW-1:0] sum;
    sum = '0;
    for (int s = 0; s < NumTypes; s++) begin
      base[s] = ThreadW'(sum);
      if (32'(sum) >= NumSlots) begin
        base[s]        = ThreadW'(NumSlots);
        remain_init[s] = '0;
      end else if (32'(quota_q[s]) > NumSlots - 32'(sum)) begin
        remain_init[s] = FitQuotaW'(NumSlots - 32'(sum));
      end else begin
        remain_init[s] = quota_q[s];
      end
      sum += SlotSumW'(quota_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q       <= '0;
      load_q        <= 1'b0;
      type_remain_q <= '0;
      type_slot_q   <= '0;
    end else begin
      load_q <= clear_i;
      if (clear_i) begin
        quota_q <= quota_i;
      end
      if (load_q) begin
        type_remain_q <= remain_init;
        type_slot_q   <= base;
      end
    end
  end

  // admitted candidates by slot, which are also the merge table
  cand_in_t   [NumSlots-1:0] slot_q;
  logic       [NumSlots-1:0] filled_q;
  merge_key_t [NumSlots-1:0] slot_key;

  // input register
  logic                      in_valid_q;
  logic       [   TypeW-1:0] in_type_q;
  cand_in_t   [   Seeds-1:0] in_row_q;

  // the candidates as the rules read them, without d0
  // verilator lint_off UNUSEDSIGNAL
  // the rules read neither the helix nor the canonical id
  cand_t      [NumSlots-1:0] slot_view;
  cand_t      [   Seeds-1:0] in_view;
  // verilator lint_on UNUSEDSIGNAL

  if (FitD0) begin : g_view
    // verilator lint_off UNUSEDSIGNAL
    cand5_t [NumSlots-1:0] slot_wide;
    cand5_t [   Seeds-1:0] in_wide;
    // verilator lint_on UNUSEDSIGNAL

    assign slot_wide = slot_q;
    assign in_wide   = in_row_q;

    always_comb begin
      for (int i = 0; i < NumSlots; i++) begin
        slot_view[i] = cand_of(slot_wide[i]);
      end
      for (int k = 0; k < Seeds; k++) begin
        in_view[k] = cand_of(in_wide[k]);
      end
    end
  end else begin : g_view
    assign slot_view = slot_q;
    assign in_view   = in_row_q;
  end

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      slot_key[i] = key_of(slot_view[i].hit, slot_view[i].stub);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_type_q  <= '0;
    end else begin
      in_valid_q <= row_valid_i;
      in_type_q  <= row_type_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      in_row_q <= row_i;
    end
  end

  // Guest test and merge compares of every position. The admissions of the row ahead reach the
  // table one cycle too late for this compare, so that row is compared on its own, and so are
  // the earlier positions of the row.
  merge_key_t [    Seeds-1:0]               in_key;
  logic       [    Seeds-1:0]               in_guest;
  logic       [    Seeds-1:0]               in_live;
  logic       [    Seeds-1:0][NumSlots-1:0] in_known;
  logic       [    Seeds-1:0][   Seeds-1:0] in_prev;
  logic       [    Seeds-1:0][   Seeds-1:0] in_pair;
  logic       [FitQuotaW-1:0]               in_remain;
  logic       [  ThreadW-1:0]               in_slot;

  logic                                     a_valid_q;
  logic                                     a_first_q;
  logic       [    TypeW-1:0]               a_type_q;
  logic       [    Seeds-1:0]               a_live_q;
  logic       [    Seeds-1:0]               a_guest_q;
  logic       [    Seeds-1:0]               a_known_q;
  logic       [    Seeds-1:0][   Seeds-1:0] a_prev_q;
  logic       [    Seeds-1:0][   Seeds-1:0] a_pair_q;
  logic       [FitQuotaW-1:0]               a_remain_q;
  logic       [  ThreadW-1:0]               a_slot_q;
  merge_key_t [    Seeds-1:0]               a_key_q;
  cand_in_t   [    Seeds-1:0]               a_row_q;

  always_comb begin
    for (int k = 0; k < Seeds; k++) begin
      in_key[k] = key_of(in_view[k].hit, in_view[k].stub);
      in_guest[k] = in_valid_q && in_view[k].valid && !has_primary(in_view[k].hit, in_view[k].stub);
      in_live[k] = in_valid_q && in_view[k].valid && !in_guest[k];
    end

    in_remain = '0;
    in_slot   = '0;
    for (int s = 0; s < NumTypes; s++) begin
      if (32'(in_type_q) == s) begin
        in_remain = type_remain_q[s];
        in_slot   = type_slot_q[s];
      end
    end

    for (int k = 0; k < Seeds; k++) begin
      for (int i = 0; i < NumSlots; i++) begin
        in_known[k][i] = filled_q[i] && slot_key[i] == in_key[k];
      end
      for (int j = 0; j < Seeds; j++) begin
        in_prev[k][j] = a_key_q[j] == in_key[k];
        in_pair[k][j] = j < k && in_key[j] == in_key[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_type_q  <= '0;
      a_live_q  <= '0;
      a_guest_q <= '0;
    end else begin
      a_valid_q <= in_valid_q;
      a_first_q <= in_valid_q && (!a_valid_q || a_type_q != in_type_q);
      a_type_q  <= in_type_q;
      a_live_q  <= in_live;
      a_guest_q <= in_guest;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Seeds; k++) begin
      a_known_q[k] <= |in_known[k];
    end
    a_prev_q   <= in_prev;
    a_pair_q   <= in_pair;
    a_remain_q <= in_remain;
    a_slot_q   <= in_slot;
    if (in_valid_q) begin
      a_key_q <= in_key;
      a_row_q <= in_row_q;
    end
  end

  // Decisions of the row, one position after the other, with the quota left and the next slot
  // of the type carried from row to row. The first row of a type takes them from the event.
  logic [FitQuotaW-1:0]              remain_q;
  logic [  ThreadW-1:0]              next_slot_q;
  logic [    Seeds-1:0]              admit_prev_q;

  logic [FitQuotaW-1:0]              remain;
  logic [  ThreadW-1:0]              first_slot;
  logic [    Seeds-1:0]              merged;
  logic [    Seeds-1:0]              admit;
  logic [    Seeds-1:0]              truncated;
  logic [    Seeds-1:0][ThreadW-1:0] admit_slot;
  logic [RowCountW-1:0]              taken;

  always_comb begin
    remain     = a_first_q ? a_remain_q : remain_q;
    first_slot = a_first_q ? a_slot_q : next_slot_q;
    taken      = '0;
    admit      = '0;
    for (int k = 0; k < Seeds; k++) begin
      merged[k] = a_known_q[k] || |(a_prev_q[k] & admit_prev_q);
      for (int j = 0; j < k; j++) begin
        merged[k] = merged[k] || (a_pair_q[k][j] && admit[j]);
      end
      admit_slot[k] = first_slot + ThreadW'(taken);
      admit[k] = a_live_q[k] && !merged[k] && 32'(taken) < 32'(remain);
      truncated[k] = a_live_q[k] && !merged[k] && 32'(taken) >= 32'(remain);
      taken = taken + RowCountW'(admit[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q     <= '0;
      next_slot_q  <= '0;
      admit_prev_q <= '0;
      filled_q     <= '0;
    end else if (clear_i) begin
      admit_prev_q <= '0;
      filled_q     <= '0;
    end else begin
      admit_prev_q <= admit;
      if (a_valid_q) begin
        remain_q    <= remain - FitQuotaW'(taken);
        next_slot_q <= first_slot + ThreadW'(taken);
      end
      for (int i = 0; i < NumSlots; i++) begin
        for (int k = 0; k < Seeds; k++) begin
          if (admit[k] && 32'(admit_slot[k]) == i) begin
            filled_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Seeds; k++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (admit[k] && 32'(admit_slot[k]) == i) begin
          slot_q[i] <= a_row_q[k];
        end
      end
    end
  end

  // counts of a row, added one cycle after its decisions
  logic [  RowCountW-1:0]             guests;
  logic [  RowCountW-1:0]             merges;
  logic [  RowCountW-1:0]             truncs;
  logic [      TypeW-1:0]             count_type_q;
  logic [  RowCountW-1:0]             guests_q;
  logic [  RowCountW-1:0]             merges_q;
  logic [  RowCountW-1:0]             truncs_q;
  logic [AdmitCountW-1:0]             guest_q;
  logic [AdmitCountW-1:0]             merge_q;
  logic [   NumTypes-1:0][SeedIdxW:0] trunc_q;

  always_comb begin
    guests = '0;
    merges = '0;
    truncs = '0;
    for (int k = 0; k < Seeds; k++) begin
      guests = guests + RowCountW'(a_guest_q[k]);
      merges = merges + RowCountW'(a_live_q[k] && merged[k]);
      truncs = truncs + RowCountW'(truncated[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_type_q <= '0;
      guests_q     <= '0;
      merges_q     <= '0;
      truncs_q     <= '0;
      guest_q      <= '0;
      merge_q      <= '0;
      trunc_q      <= '0;
    end else begin
      count_type_q <= a_type_q;
      guests_q     <= guests;
      merges_q     <= merges;
      truncs_q     <= truncs;
      if (clear_i) begin
        guest_q <= '0;
        merge_q <= '0;
        trunc_q <= '0;
      end else begin
        guest_q <= guest_q + AdmitCountW'(guests_q);
        merge_q <= merge_q + AdmitCountW'(merges_q);
        for (int s = 0; s < NumTypes; s++) begin
          if (32'(count_type_q) == s) begin
            trunc_q[s] <= trunc_q[s] + (SeedIdxW + 1)'(truncs_q);
          end
        end
      end
    end
  end

  // fit input writes, every slot in order with its candidate or empty
  logic                   wr_en_q;
  logic     [        1:0] wr_page_q;
  logic     [ThreadW-1:0] wr_slot_q;
  cand_in_t               wr_cand_q;
  cand_in_t               fill_cand;

  always_comb begin
    fill_cand = '0;
    for (int i = 0; i < NumSlots; i++) begin
      if (32'(fill_slot_i) == i && filled_q[i]) begin
        fill_cand = slot_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_page_q <= '0;
      wr_slot_q <= '0;
    end else begin
      wr_en_q   <= fill_valid_i;
      wr_page_q <= page_i;
      wr_slot_q <= fill_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_cand_q <= fill_valid_i ? fill_cand : '0;
  end

  // the record is packed in field order, so a vector of its width is filled the same way
  assign fit_wr_o = fit_in_t'({wr_en_q, wr_page_q, wr_slot_q, wr_cand_q});
  assign guest_o  = guest_q;
  assign merge_o  = merge_q;
  assign trunc_o  = trunc_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(counts_fit_report, NumTypes * SeedsPerEngine < 2 ** AdmitCountW)
  `GCT_ASSERT_INIT(candidate_record_known,
                   $bits(cand_in_t) == $bits(cand_t) || $bits(cand_in_t) == $bits(cand5_t))
  `GCT_ASSERT_INIT(fit_record_fits,
                   $bits(fit_in_t) == $bits(fit_wr_t) - $bits(cand_t) + $bits(cand_in_t))
  `GCT_ASSERT(fill_after_decisions, !(a_valid_q && fill_valid_i))
  `GCT_ASSERT(slot_in_range, wr_en_q |-> 32'(wr_slot_q) < NumSlots)
  `GCT_ASSERT(clear_while_idle, clear_i |-> !in_valid_q && !a_valid_q && !fill_valid_i)
  `GCT_ASSERT(quotas_before_rows, clear_i || load_q |-> !row_valid_i && !in_valid_q)
  `GCT_ASSERT(live_in_rows, !a_valid_q |-> a_live_q == '0 && a_guest_q == '0)
  `GCT_ASSERT(guest_never_live, (a_live_q & a_guest_q) == '0)
  `GCT_ASSERT(rows_in_type_order, in_valid_q && a_valid_q |-> in_type_q >= a_type_q)
  `GCT_ASSERT(one_outcome, (admit & truncated) == '0 && (admit & merged) == '0)
  for (genvar k = 0; k < Seeds; k++) begin : g_check
    `GCT_ASSERT(admit_into_free_slot,
                admit[k] |-> 32'(admit_slot[k]) < NumSlots && !filled_q[admit_slot[k]])
  end
  // verilator lint_on SYNCASYNCNET

`ifndef SYNTHESIS
  // Every candidate read is a guest, merged, truncated or in a slot once the last row is
  // counted, and the slots hold distinct stub sets with a primary copy each.
  localparam int unsigned TruncSumW = AdmitCountW + 1;

  logic [AdmitCountW-1:0] read_q;
  logic [AdmitCountW-1:0] read_row;
  logic [  TruncSumW-1:0] accounted;
  logic                   settled;
  logic                   slots_distinct;
  logic                   slots_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (clear_i) begin
      read_q <= '0;
    end else begin
      read_q <= read_q + read_row;
    end
  end

  always_comb begin
    read_row = '0;
    for (int k = 0; k < Seeds; k++) begin
      read_row = read_row + AdmitCountW'(in_valid_q && in_view[k].valid);
    end
    accounted = TruncSumW'(guest_q) + TruncSumW'(merge_q);
    for (int s = 0; s < NumTypes; s++) begin
      accounted = accounted + TruncSumW'(trunc_q[s]);
    end
    for (int i = 0; i < NumSlots; i++) begin
      accounted = accounted + TruncSumW'(filled_q[i]);
    end
    settled = fill_valid_i && 32'(fill_slot_i) == NumSlots - 1;

    slots_distinct = 1'b1;
    slots_own = 1'b1;
    for (int i = 0; i < NumSlots; i++) begin
      if (filled_q[i] && !has_primary(slot_view[i].hit, slot_view[i].stub)) begin
        slots_own = 1'b0;
      end
      for (int j = 0; j < i; j++) begin
        if (filled_q[i] && filled_q[j] && slot_key[i] == slot_key[j]) begin
          slots_distinct = 1'b0;
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  `GCT_ASSERT(every_candidate_counted, settled |-> accounted == TruncSumW'(read_q))
  `GCT_ASSERT(no_merge_left_in_slots, slots_distinct)
  `GCT_ASSERT(no_guest_in_slots, slots_own)
  `GCT_COVER(merge_outside_table, (a_live_q & merged & ~a_known_q) != '0)
  `GCT_COVER(guest_and_admit_in_row, a_guest_q != '0 && admit != '0)
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
