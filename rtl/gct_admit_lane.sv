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
    input  logic                                       refused_i,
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
  localparam int unsigned TakenW = $clog2(Seeds + 1);
  localparam bit FitD0 = $bits(cand_in_t) == $bits(cand5_t);
  localparam int unsigned GuestRowW = $clog2(Seeds + NumSlots + 1);
  localparam int unsigned KeptGuests = 8;
  localparam int unsigned KeptW = $clog2(KeptGuests + 1);
  localparam int unsigned KeptSumW = $clog2(KeptGuests + Seeds + 1);

  // rank of the L1 position
  localparam int unsigned RankW = 2;
  localparam logic [RankW-1:0] RankPair = 2'd0;
  localparam logic [RankW-1:0] RankTriplet = 2'd1;
  localparam logic [RankW-1:0] RankL1 = 2'd2;

  function automatic logic [NumTypes-1:0] triplet_types();
    logic [NumTypes-1:0] triplet;
    for (int s = 0; s < NumTypes; s++) begin
      triplet[s] = SeedLayers[s].triplet;
    end
    return triplet;
  endfunction

  localparam logic [NumTypes-1:0] TripletTypes = triplet_types();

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

  // the track belongs to the region that holds its L1 stub, or else its projection into L1,
  // and a region takes no track without a primary stub once the router refused one of its copies
  function automatic logic guest_of(logic [NumLayers-1:0] hit, stub_t [NumLayers-1:0] stub,
                                    logic outside, logic refused);
    logic own;
    own = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      own = own || (hit[l] && stub[l].primary);
    end
    return hit[0] ? !stub[0].primary : outside || (!own && refused);
  endfunction

  function automatic logic [RankW-1:0] rank_of(logic l1_hit, logic triplet);
    return l1_hit ? RankL1 : triplet ? RankTriplet : RankPair;
  endfunction

  // at least two layers hit by both with the same origin, where the keys hold zero origins in
  // the layers without a hit
  function automatic logic shares_two(merge_key_t a, merge_key_t b);
    logic [NumLayers-1:0] same;
    for (int l = 0; l < NumLayers; l++) begin
      same[l] = a.hit[l] && b.hit[l] && a.origin[l] == b.origin[l];
    end
    return (same & (same - 1'b1)) != '0;
  endfunction

  // Quotas and refusal of the event, then the first slot of every type and its quota cut to the
  // slots left, so that no quota sum can admit past the last slot. The first slot stops at the
  // slot count, because rule 2 takes every slot below it for one of a lower type.
  logic [NumTypes-1:0][FitQuotaW-1:0] quota_q;
  logic                               refused_q;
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
      refused_q     <= 1'b0;
      load_q        <= 1'b0;
      type_remain_q <= '0;
      type_slot_q   <= '0;
    end else begin
      load_q <= clear_i;
      if (clear_i) begin
        quota_q   <= quota_i;
        refused_q <= refused_i;
      end
      if (load_q) begin
        type_remain_q <= remain_init;
        type_slot_q   <= base;
      end
    end
  end

  // admitted candidates by slot, which are also the merge table
  cand_in_t   [NumSlots-1:0]            slot_q;
  logic       [NumSlots-1:0][RankW-1:0] slot_rank_q;
  logic       [NumSlots-1:0]            filled_q;
  merge_key_t [NumSlots-1:0]            slot_key;

  // input register
  logic                                 in_valid_q;
  logic       [   TypeW-1:0]            in_type_q;
  cand_in_t   [   Seeds-1:0]            in_row_q;

  // the candidates as the rules read them, without d0
  // verilator lint_off UNUSEDSIGNAL
  // the rules read neither the helix nor the canonical id
  cand_t      [NumSlots-1:0]            slot_view;
  cand_t      [   Seeds-1:0]            in_view;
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

  // rule-1 guests of rank 1 or 2, the first of the event kept for the positions after them
  logic       [     KeptW-1:0] kept_q;
  logic       [KeptGuests-1:0] kept_valid_q;
  merge_key_t [KeptGuests-1:0] kept_key_q;
  logic       [KeptGuests-1:0] kept_l1_q;

  // Guest tests and compares of every position. The merge compares go against the table, the
  // row ahead, whose admissions reach the table one cycle too late for this compare, and the
  // earlier positions. A rule-1 guest is compared the same way with the candidates it would
  // take out of their slots, of lower rank or of its rank and a lower type. The first row of a
  // type takes the quota and first slot of its type along.
  merge_key_t [     Seeds-1:0]               in_key;
  logic       [     Seeds-1:0][   RankW-1:0] in_rank;
  logic       [     Seeds-1:0]               in_first;
  logic       [     Seeds-1:0]               in_lead;
  logic       [     Seeds-1:0]               in_keep;
  logic       [     Seeds-1:0][   KeptW-1:0] in_keep_at;
  logic       [     Seeds-1:0]               in_second;
  logic       [     Seeds-1:0]               in_live;
  logic       [     Seeds-1:0]               in_guest;
  logic       [     Seeds-1:0][NumSlots-1:0] in_known;
  logic       [     Seeds-1:0][   Seeds-1:0] in_prev;
  logic       [     Seeds-1:0][   Seeds-1:0] in_pair;
  logic       [     Seeds-1:0][NumSlots-1:0] in_evict_slot;
  logic       [     Seeds-1:0][   Seeds-1:0] in_evict_prev;
  logic       [     Seeds-1:0][   Seeds-1:0] in_evict_pair;
  logic       [  NumSlots-1:0]               in_lower_slot;
  logic                                      in_lower_prev;
  logic       [     KeptW-1:0]               in_kept;
  logic       [ FitQuotaW-1:0]               in_remain;
  logic       [   ThreadW-1:0]               in_slot;

  logic                                      a_valid_q;
  logic                                      a_first_q;
  logic       [     TypeW-1:0]               a_type_q;
  logic       [     Seeds-1:0]               a_live_q;
  logic       [     Seeds-1:0]               a_guest_q;
  logic       [     Seeds-1:0][NumSlots-1:0] a_known_q;
  logic       [     Seeds-1:0][   Seeds-1:0] a_prev_q;
  logic       [     Seeds-1:0][   Seeds-1:0] a_pair_q;
  logic       [     Seeds-1:0][NumSlots-1:0] a_evict_slot_q;
  logic       [     Seeds-1:0][   Seeds-1:0] a_evict_prev_q;
  logic       [     Seeds-1:0][   Seeds-1:0] a_evict_pair_q;
  logic       [ FitQuotaW-1:0]               a_remain_q;
  logic       [   ThreadW-1:0]               a_slot_q;
  merge_key_t [     Seeds-1:0]               a_key_q;
  logic       [     Seeds-1:0][   RankW-1:0] a_rank_q;
  cand_in_t   [     Seeds-1:0]               a_row_q;

  always_comb begin
    logic [KeptSumW-1:0] leads;
    logic                triplet;
    triplet = 1'b0;
    for (int s = 0; s < NumTypes; s++) begin
      if (32'(in_type_q) == s) begin
        triplet = TripletTypes[s];
      end
    end

    leads = '0;
    for (int k = 0; k < Seeds; k++) begin
      in_key[k] = key_of(in_view[k].hit, in_view[k].stub);
      in_rank[k] = rank_of(in_view[k].hit[0], triplet);
      in_first[k] = in_valid_q && in_view[k].valid &&
          guest_of(in_view[k].hit, in_view[k].stub, in_view[k].outside, refused_q);
      in_lead[k] = in_first[k] && in_rank[k] != RankPair;
      in_keep_at[k] = KeptW'(32'(kept_q) + 32'(leads));
      in_keep[k] = in_lead[k] && 32'(kept_q) + 32'(leads) < KeptGuests;
      leads = leads + KeptSumW'(in_lead[k]);
    end
    in_kept = (32'(kept_q) + 32'(leads) < KeptGuests) ? KeptW'(32'(kept_q) + 32'(leads)) :
        KeptW'(KeptGuests);

    // rule 2 against the kept guests ahead of the position
    for (int k = 0; k < Seeds; k++) begin
      in_second[k] = 1'b0;
      for (int e = 0; e < KeptGuests; e++) begin
        if (kept_valid_q[e] && shares_two(kept_key_q[e], in_key[k])
            && rank_of(kept_l1_q[e], 1'b1) > in_rank[k]) begin
          in_second[k] = 1'b1;
        end
      end
      for (int j = 0; j < k; j++) begin
        if (in_keep[j] && shares_two(in_key[j], in_key[k]) && in_rank[j] > in_rank[k]) begin
          in_second[k] = 1'b1;
        end
      end
      in_second[k] = in_second[k] && in_valid_q && in_view[k].valid && !in_first[k];
      in_guest[k]  = in_first[k] || in_second[k];
      in_live[k]   = in_valid_q && in_view[k].valid && !in_guest[k];
    end

    in_remain = '0;
    in_slot   = '0;
    for (int s = 0; s < NumTypes; s++) begin
      if (32'(in_type_q) == s) begin
        in_remain = type_remain_q[s];
        in_slot   = type_slot_q[s];
      end
    end

    // Rows come in type order and a row holds one type, so the slots below the first slot of
    // the type and a row ahead of another type hold the lower types.
    for (int i = 0; i < NumSlots; i++) begin
      in_lower_slot[i] = 32'(i) < 32'(in_slot);
    end
    in_lower_prev = a_type_q != in_type_q;

    for (int k = 0; k < Seeds; k++) begin
      for (int i = 0; i < NumSlots; i++) begin
        in_known[k][i] = filled_q[i] && slot_key[i] == in_key[k];
        in_evict_slot[k][i] = in_first[k] && filled_q[i]
            && (slot_rank_q[i] < in_rank[k] || slot_rank_q[i] == in_rank[k] && in_lower_slot[i])
            && shares_two(slot_key[i], in_key[k]);
      end
      for (int j = 0; j < Seeds; j++) begin
        in_prev[k][j] = a_key_q[j] == in_key[k];
        in_pair[k][j] = j < k && in_key[j] == in_key[k];
        in_evict_prev[k][j] = in_first[k]
            && (a_rank_q[j] < in_rank[k] || a_rank_q[j] == in_rank[k] && in_lower_prev)
            && shares_two(a_key_q[j], in_key[k]);
        in_evict_pair[k][j] = j < k && in_first[k] && in_rank[j] < in_rank[k]
            && shares_two(in_key[j], in_key[k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= '0;
      kept_valid_q <= '0;
    end else if (clear_i) begin
      kept_q       <= '0;
      kept_valid_q <= '0;
    end else begin
      kept_q <= in_kept;
      for (int k = 0; k < Seeds; k++) begin
        for (int e = 0; e < KeptGuests; e++) begin
          if (in_keep[k] && 32'(in_keep_at[k]) == e) begin
            kept_valid_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Seeds; k++) begin
      for (int e = 0; e < KeptGuests; e++) begin
        if (in_keep[k] && 32'(in_keep_at[k]) == e) begin
          kept_key_q[e] <= in_key[k];
          kept_l1_q[e]  <= in_rank[k] == RankL1;
        end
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
    a_known_q      <= in_known;
    a_prev_q       <= in_prev;
    a_pair_q       <= in_pair;
    a_evict_slot_q <= in_evict_slot;
    a_evict_prev_q <= in_evict_prev;
    a_evict_pair_q <= in_evict_pair;
    a_remain_q     <= in_remain;
    a_slot_q       <= in_slot;
    if (in_valid_q) begin
      a_key_q  <= in_key;
      a_rank_q <= in_rank;
      a_row_q  <= in_row_q;
    end
  end

  // Decisions of the row, one position after the other as the rule takes them, with the quota
  // left and the next slot of the type carried from row to row. A position sees the slots
  // emptied by the positions ahead of it, and the row ahead only with the admissions that
  // stayed in their slots.
  logic [FitQuotaW-1:0]              remain_q;
  logic [  ThreadW-1:0]              next_slot_q;
  logic [    Seeds-1:0]              stay_prev_q;
  logic [    Seeds-1:0][ThreadW-1:0] slot_prev_q;

  logic [FitQuotaW-1:0]              remain;
  logic [  ThreadW-1:0]              first_slot;
  logic [    Seeds-1:0]              merged;
  logic [    Seeds-1:0]              admit;
  logic [    Seeds-1:0]              refused;
  logic [    Seeds-1:0][ThreadW-1:0] admit_slot;
  logic [   TakenW-1:0]              taken;
  logic [ NumSlots-1:0]              slot_gone;
  logic [    Seeds-1:0]              prev_gone;
  logic [    Seeds-1:0]              row_gone;
  logic [ NumSlots-1:0]              evict_slot;
  logic [    Seeds-1:0]              evict_prev;
  logic [    Seeds-1:0]              evict_row;
  logic [    Seeds-1:0]              stay;

  always_comb begin
    remain     = a_first_q ? a_remain_q : remain_q;
    first_slot = a_first_q ? a_slot_q : next_slot_q;
    taken      = '0;
    merged     = '0;
    admit      = '0;
    slot_gone  = '0;
    prev_gone  = '0;
    row_gone   = '0;
    for (int k = 0; k < Seeds; k++) begin
      merged[k] = |(a_known_q[k] & filled_q & ~slot_gone)
          || |(a_prev_q[k] & stay_prev_q & ~prev_gone);
      for (int j = 0; j < k; j++) begin
        merged[k] = merged[k] || (a_pair_q[k][j] && admit[j] && !row_gone[j]);
      end
      admit_slot[k] = first_slot + ThreadW'(taken);
      admit[k] = a_live_q[k] && !merged[k] && 32'(taken) < 32'(remain);
      refused[k] = a_live_q[k] && !merged[k] && 32'(taken) >= 32'(remain);
      taken = taken + TakenW'(admit[k]);
      slot_gone = slot_gone | a_evict_slot_q[k];
      prev_gone = prev_gone | a_evict_prev_q[k];
      row_gone  = row_gone | a_evict_pair_q[k];
    end
    evict_slot = filled_q & slot_gone;
    evict_prev = stay_prev_q & prev_gone;
    evict_row  = admit & row_gone;
    stay       = admit & ~row_gone;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q    <= '0;
      next_slot_q <= '0;
      stay_prev_q <= '0;
      filled_q    <= '0;
    end else if (clear_i) begin
      stay_prev_q <= '0;
      filled_q    <= '0;
    end else begin
      stay_prev_q <= stay;
      if (a_valid_q) begin
        remain_q    <= remain - FitQuotaW'(taken);
        next_slot_q <= first_slot + ThreadW'(taken);
      end
      for (int i = 0; i < NumSlots; i++) begin
        if (evict_slot[i]) begin
          filled_q[i] <= 1'b0;
        end
        for (int j = 0; j < Seeds; j++) begin
          if (evict_prev[j] && 32'(slot_prev_q[j]) == i) begin
            filled_q[i] <= 1'b0;
          end
        end
        for (int k = 0; k < Seeds; k++) begin
          if (stay[k] && 32'(admit_slot[k]) == i) begin
            filled_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_prev_q <= admit_slot;
    for (int k = 0; k < Seeds; k++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (admit[k] && 32'(admit_slot[k]) == i) begin
          slot_q[i]      <= a_row_q[k];
          slot_rank_q[i] <= a_rank_q[k];
        end
      end
    end
  end

  // counts of a row, added one cycle after its decisions, where every candidate taken out of
  // its slot counts as a guest
  logic [     TakenW-1:0]             merges;
  logic [  GuestRowW-1:0]             guests;
  logic [     TakenW-1:0]             refusals;
  logic [      TypeW-1:0]             count_type_q;
  logic [     TakenW-1:0]             merges_q;
  logic [  GuestRowW-1:0]             guests_q;
  logic [     TakenW-1:0]             refusals_q;
  logic [AdmitCountW-1:0]             guest_q;
  logic [AdmitCountW-1:0]             merge_q;
  logic [   NumTypes-1:0][SeedIdxW:0] trunc_q;

  always_comb begin
    merges   = '0;
    guests   = '0;
    refusals = '0;
    for (int k = 0; k < Seeds; k++) begin
      merges   = merges + TakenW'(a_live_q[k] && merged[k]);
      guests   = guests + GuestRowW'(a_guest_q[k]) + GuestRowW'(evict_prev[k])
          + GuestRowW'(evict_row[k]);
      refusals = refusals + TakenW'(refused[k]);
    end
    for (int i = 0; i < NumSlots; i++) begin
      guests = guests + GuestRowW'(evict_slot[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_type_q <= '0;
      merges_q     <= '0;
      guests_q     <= '0;
      refusals_q   <= '0;
      guest_q      <= '0;
      merge_q      <= '0;
      trunc_q      <= '0;
    end else begin
      count_type_q <= a_type_q;
      merges_q     <= merges;
      guests_q     <= guests;
      refusals_q   <= refusals;
      if (clear_i) begin
        guest_q <= '0;
        merge_q <= '0;
        trunc_q <= '0;
      end else begin
        guest_q <= guest_q + AdmitCountW'(guests_q);
        merge_q <= merge_q + AdmitCountW'(merges_q);
        for (int s = 0; s < NumTypes; s++) begin
          if (32'(count_type_q) == s) begin
            trunc_q[s] <= trunc_q[s] + (SeedIdxW + 1)'(refusals_q);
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
  `GCT_ASSERT(kept_within_store, kept_q <= KeptW'(KeptGuests))
  `GCT_ASSERT(kept_valid_in_order, kept_valid_q == KeptGuests'((1 << kept_q) - 1))
  for (genvar k = 0; k < Seeds; k++) begin : g_check
    `GCT_ASSERT(admit_into_free_slot,
                admit[k] |-> 32'(admit_slot[k]) < NumSlots && !filled_q[admit_slot[k]])
    `GCT_ASSERT(keep_within_store, in_keep[k] |-> 32'(in_keep_at[k]) < KeptGuests)
    `GCT_ASSERT(second_never_first, !(in_first[k] && in_second[k]))
  end
  // verilator lint_on SYNCASYNCNET

`ifndef SYNTHESIS
  // Every candidate read is a guest, merged, refused or in a slot once the last row is counted,
  // and no slot left holds a candidate that a kept guest of higher rank shares two stubs with.
  localparam int unsigned TruncSumW = AdmitCountW + 1;

  logic [AdmitCountW-1:0] read_q;
  logic [AdmitCountW-1:0] read_row;
  logic [  TruncSumW-1:0] accounted;
  logic                   settled;
  logic                   conflict;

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
    settled  = fill_valid_i && 32'(fill_slot_i) == NumSlots - 1;
    conflict = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      for (int e = 0; e < KeptGuests; e++) begin
        if (filled_q[i] && kept_valid_q[e] && shares_two(kept_key_q[e], slot_key[i])
            && rank_of(kept_l1_q[e], 1'b1) > slot_rank_q[i]) begin
          conflict = 1'b1;
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  `GCT_ASSERT(every_candidate_counted, settled |-> accounted == TruncSumW'(read_q))
  `GCT_ASSERT(no_slot_under_kept_guest, settled |-> !conflict)
  `GCT_COVER(slot_emptied, evict_slot != '0 || evict_prev != '0 || evict_row != '0)
  `GCT_COVER(kept_store_full, settled && kept_q == KeptW'(KeptGuests))
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
