`include "gct_assert.svh"

module gct_monitor_counters
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // sizes are parameters so that the unit can be built at reduced sizes
    parameter int unsigned NumLinks = gct_pkg::NumLinks,
    parameter int unsigned NumRegions = gct_pkg::NumRegions,
    parameter int unsigned NumTypes = NumSeedTypes,
    localparam int unsigned NumMems = NumRegions * MemsPerRegion
    // verilator lint_on VARHIDDEN
) (
    input  logic     clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input  logic     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input logic                        lnk_rpt_valid_i,
    input link_err_t                   lnk_err_i         [  NumLinks],
    input logic                        rtr_rpt_valid_i,
    input logic      [     TruncW-1:0] rtr_port_trunc_i  [   NumMems],
    input logic      [     TruncW-1:0] rtr_budget_trunc_i[   NumMems],
    input logic      [     TruncW-1:0] rtr_unrouted_i,
    input logic                        seed_rpt_valid_i,
    input logic      [     TruncW-1:0] seed_pair_trunc_i [NumRegions][NumTypes],
    input logic      [     TruncW-1:0] seed_sbuf_trunc_i [NumRegions][NumTypes],
    input logic                        match_rpt_valid_i,
    input logic      [     SeedIdxW:0] match_trunc_i     [NumRegions][NumTypes],
    input logic      [     GrantW-1:0] match_grants_i    [  NumTypes],
    input logic                        adm_rpt_valid_i,
    input logic      [AdmitCountW-1:0] adm_guest_i       [NumRegions],
    input logic      [AdmitCountW-1:0] adm_merge_i       [NumRegions],
    input logic      [     SeedIdxW:0] adm_fit_trunc_i   [NumRegions][NumTypes],
    input logic                        dup_rpt_valid_i,
    input logic      [            6:0] dup_removed_i     [NumRegions],
    input logic                        fmt_rpt_valid_i,
    input logic      [            6:0] fmt_region_drop_i [NumRegions],
    input logic      [            6:0] fmt_overflow_i,
    input logic                        fmt_page_drop_i,
    input logic                        rec_written_i,
    input logic                        rec_dropped_i,
    input logic                        spy_sent_i,
    input logic                        spy_busy_drop_i,
    input logic                        spy_size_drop_i
);

  localparam int unsigned NumCauses = 3;

  // counter map
  localparam int unsigned BaseLink = 'h0100;
  localparam int unsigned BasePort = 'h0400;
  localparam int unsigned BaseBudget = 'h0500;
  localparam int unsigned BasePair = 'h0600;
  localparam int unsigned BaseSbuf = 'h0800;
  localparam int unsigned BaseMatch = 'h0A00;
  localparam int unsigned BaseFit = 'h0C00;
  localparam int unsigned BaseGuest = 'h0E00;
  localparam int unsigned BaseMerge = 'h0E20;
  localparam int unsigned BaseDup = 'h0E40;
  localparam int unsigned BaseCap = 'h0E60;
  localparam int unsigned AddrOverflow = 'h0E80;
  localparam int unsigned AddrPageDrop = 'h0E84;
  localparam int unsigned AddrRecDrop = 'h0E88;
  localparam int unsigned AddrUnrouted = 'h0E8C;
  localparam int unsigned AddrRecWritten = 'h0E90;
  localparam int unsigned AddrClear = 'h0F00;
  localparam int unsigned BaseGrant = 'h0F40;

  localparam int unsigned WordShift = 2;
  localparam int unsigned LinkShift = 4;
  localparam int unsigned RegionShift = 6;

  localparam int unsigned IndexW = 8;
  localparam int unsigned LinkIdxW = $clog2(NumLinks);
  localparam int unsigned CauseIdxW = $clog2(NumCauses);
  localparam int unsigned MemIdxW = $clog2(NumMems);
  localparam int unsigned RegionIdxW = $clog2(NumRegions);
  localparam int unsigned TypeIdxW = $clog2((NumTypes > 1) ? NumTypes : 2);
  localparam int unsigned ColumnW = 4;

  typedef struct packed {
    logic               hit;
    logic [IndexW-1:0]  row;
    logic [ColumnW-1:0] col;
  } slot_t;

  // rows of 1 << shift bytes, columns of one word
  function automatic slot_t locate(input logic [ApbAddrW-1:0] addr, input int unsigned base,
                                   input int unsigned shift, input int unsigned rows,
                                   input int unsigned cols);
    logic [ApbAddrW-1:0] rel;
    slot_t slot;
    rel = addr - ApbAddrW'(base);
    slot.row = IndexW'(rel >> shift);
    slot.col = ColumnW'((rel & ApbAddrW'((1 << shift) - 1)) >> WordShift);
    slot.hit = (32'(addr) >= base) && (32'(rel >> shift) < rows) && (32'(slot.col) < cols)
             && (addr[WordShift-1:0] == '0);
    return slot;
  endfunction

  // one return at the end, because Verilator 5.052 loses the coverage count of an if arm
  // that ends in a return
  function automatic logic [CntW-1:0] bump(input logic [CntW-1:0] value, input logic clear,
                                           input logic valid, input logic [CntW-1:0] step);
    logic [CntW-1:0] result;
    if (clear) begin
      result = '0;
    end else begin
      result = valid ? sat_inc(value, step) : value;
    end
    return result;
  endfunction

  function automatic logic [GrantCntW-1:0] bump_grant(input logic [GrantCntW-1:0] value,
                                                      input logic clear, input logic valid,
                                                      input logic [GrantW-1:0] step);
    logic [  GrantCntW:0] sum;
    logic [GrantCntW-1:0] result;
    sum = {1'b0, value} + (GrantCntW + 1)'(step);
    if (clear) begin
      result = '0;
    end else if (valid) begin
      result = sum[GrantCntW] ? '1 : sum[GrantCntW-1:0];
    end else begin
      result = value;
    end
    return result;
  endfunction

  logic  [     CntW-1:0] link_q          [  NumLinks] [NumCauses];
  logic  [     CntW-1:0] port_q          [   NumMems];
  logic  [     CntW-1:0] budget_q        [   NumMems];
  logic  [     CntW-1:0] pair_q          [NumRegions] [ NumTypes];
  logic  [     CntW-1:0] sbuf_q          [NumRegions] [ NumTypes];
  logic  [     CntW-1:0] match_q         [NumRegions] [ NumTypes];
  logic  [     CntW-1:0] fit_q           [NumRegions] [ NumTypes];
  logic  [     CntW-1:0] guest_q         [NumRegions];
  logic  [     CntW-1:0] merge_q         [NumRegions];
  logic  [     CntW-1:0] dup_q           [NumRegions];
  logic  [     CntW-1:0] cap_q           [NumRegions];
  logic  [GrantCntW-1:0] grant_q         [  NumTypes];
  logic  [     CntW-1:0] overflow_q;
  logic  [     CntW-1:0] page_drop_q;
  logic  [     CntW-1:0] rec_drop_q;
  logic  [     CntW-1:0] unrouted_q;
  logic  [     CntW-1:0] rec_written_q;
  logic  [     CntW-1:0] spy_sent_q;
  logic  [     CntW-1:0] spy_busy_drop_q;
  logic  [     CntW-1:0] spy_size_drop_q;

  logic                  ready_q;
  logic                  err_q;
  logic                  clear_q;
  logic  [ ApbDataW-1:0] rdata_q;

  logic                  take;
  logic                  hit;
  logic                  is_clear;
  logic                  is_grant;
  logic  [     CntW-1:0] value;
  logic  [NumCauses-1:0] cause           [  NumLinks];
  slot_t                 link_slot;
  // verilator lint_off UNUSEDSIGNAL
  // single-column groups use the row only
  slot_t                 port_slot;
  slot_t                 budget_slot;
  slot_t                 guest_slot;
  slot_t                 merge_slot;
  slot_t                 dup_slot;
  slot_t                 cap_slot;
  slot_t                 grant_slot;
  // verilator lint_on UNUSEDSIGNAL
  slot_t                 pair_slot;
  slot_t                 sbuf_slot;
  slot_t                 match_slot;
  slot_t                 fit_slot;

  // counter updates, a clear wins over an increment in the same cycle
  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      cause[l] = {lnk_err_i[l].frame, lnk_err_i[l].crc, lnk_err_i[l].hdr};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < NumCauses; c++) begin
          link_q[l][c] <= '0;
        end
      end
      for (int m = 0; m < NumMems; m++) begin
        port_q[m]   <= '0;
        budget_q[m] <= '0;
      end
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          pair_q[r][s]  <= '0;
          sbuf_q[r][s]  <= '0;
          match_q[r][s] <= '0;
          fit_q[r][s]   <= '0;
        end
        guest_q[r] <= '0;
        merge_q[r] <= '0;
        dup_q[r]   <= '0;
        cap_q[r]   <= '0;
      end
      for (int s = 0; s < NumTypes; s++) begin
        grant_q[s] <= '0;
      end
      overflow_q      <= '0;
      page_drop_q     <= '0;
      rec_drop_q      <= '0;
      unrouted_q      <= '0;
      rec_written_q   <= '0;
      spy_sent_q      <= '0;
      spy_busy_drop_q <= '0;
      spy_size_drop_q <= '0;
    end else begin
      for (int l = 0; l < NumLinks; l++) begin
        for (int c = 0; c < NumCauses; c++) begin
          link_q[l][c] <= bump(link_q[l][c], clear_q, lnk_rpt_valid_i, CntW'(cause[l][c]));
        end
      end
      for (int m = 0; m < NumMems; m++) begin
        port_q[m]   <= bump(port_q[m], clear_q, rtr_rpt_valid_i, CntW'(rtr_port_trunc_i[m]));
        budget_q[m] <= bump(budget_q[m], clear_q, rtr_rpt_valid_i, CntW'(rtr_budget_trunc_i[m]));
      end
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          pair_q[r][s] <= bump(
              pair_q[r][s], clear_q, seed_rpt_valid_i, CntW'(seed_pair_trunc_i[r][s])
          );
          sbuf_q[r][s] <= bump(
              sbuf_q[r][s], clear_q, seed_rpt_valid_i, CntW'(seed_sbuf_trunc_i[r][s])
          );
          match_q[r][s] <= bump(
              match_q[r][s], clear_q, match_rpt_valid_i, CntW'(match_trunc_i[r][s])
          );
          fit_q[r][s] <= bump(fit_q[r][s], clear_q, adm_rpt_valid_i, CntW'(adm_fit_trunc_i[r][s]));
        end
        guest_q[r] <= bump(guest_q[r], clear_q, adm_rpt_valid_i, CntW'(adm_guest_i[r]));
        merge_q[r] <= bump(merge_q[r], clear_q, adm_rpt_valid_i, CntW'(adm_merge_i[r]));
        dup_q[r]   <= bump(dup_q[r], clear_q, dup_rpt_valid_i, CntW'(dup_removed_i[r]));
        cap_q[r]   <= bump(cap_q[r], clear_q, fmt_rpt_valid_i, CntW'(fmt_region_drop_i[r]));
      end
      for (int s = 0; s < NumTypes; s++) begin
        grant_q[s] <= bump_grant(grant_q[s], clear_q, match_rpt_valid_i, match_grants_i[s]);
      end
      overflow_q      <= bump(overflow_q, clear_q, fmt_rpt_valid_i, CntW'(fmt_overflow_i));
      page_drop_q     <= bump(page_drop_q, clear_q, fmt_rpt_valid_i, CntW'(fmt_page_drop_i));
      unrouted_q      <= bump(unrouted_q, clear_q, rtr_rpt_valid_i, CntW'(rtr_unrouted_i));
      rec_drop_q      <= bump(rec_drop_q, clear_q, rec_dropped_i, CntW'(1));
      rec_written_q   <= bump(rec_written_q, clear_q, rec_written_i, CntW'(1));
      spy_sent_q      <= bump(spy_sent_q, clear_q, spy_sent_i, CntW'(1));
      spy_busy_drop_q <= bump(spy_busy_drop_q, clear_q, spy_busy_drop_i, CntW'(1));
      spy_size_drop_q <= bump(spy_size_drop_q, clear_q, spy_size_drop_i, CntW'(1));
    end
  end

  // read decode
  always_comb begin
    link_slot   = locate(reg_req_i.addr, BaseLink, LinkShift, NumLinks, NumCauses);
    port_slot   = locate(reg_req_i.addr, BasePort, WordShift, NumMems, 1);
    budget_slot = locate(reg_req_i.addr, BaseBudget, WordShift, NumMems, 1);
    pair_slot   = locate(reg_req_i.addr, BasePair, RegionShift, NumRegions, NumTypes);
    sbuf_slot   = locate(reg_req_i.addr, BaseSbuf, RegionShift, NumRegions, NumTypes);
    match_slot  = locate(reg_req_i.addr, BaseMatch, RegionShift, NumRegions, NumTypes);
    fit_slot    = locate(reg_req_i.addr, BaseFit, RegionShift, NumRegions, NumTypes);
    guest_slot  = locate(reg_req_i.addr, BaseGuest, WordShift, NumRegions, 1);
    merge_slot  = locate(reg_req_i.addr, BaseMerge, WordShift, NumRegions, 1);
    dup_slot    = locate(reg_req_i.addr, BaseDup, WordShift, NumRegions, 1);
    cap_slot    = locate(reg_req_i.addr, BaseCap, WordShift, NumRegions, 1);
    grant_slot  = locate(reg_req_i.addr, BaseGrant, WordShift, NumTypes, 1);
  end

  always_comb begin
    hit      = 1'b1;
    is_clear = 1'b0;
    is_grant = 1'b0;
    value    = '0;
    if (link_slot.hit) begin
      value = link_q[link_slot.row[LinkIdxW-1:0]][link_slot.col[CauseIdxW-1:0]];
    end else if (port_slot.hit) begin
      value = port_q[port_slot.row[MemIdxW-1:0]];
    end else if (budget_slot.hit) begin
      value = budget_q[budget_slot.row[MemIdxW-1:0]];
    end else if (pair_slot.hit) begin
      value = pair_q[pair_slot.row[RegionIdxW-1:0]][pair_slot.col[TypeIdxW-1:0]];
    end else if (sbuf_slot.hit) begin
      value = sbuf_q[sbuf_slot.row[RegionIdxW-1:0]][sbuf_slot.col[TypeIdxW-1:0]];
    end else if (match_slot.hit) begin
      value = match_q[match_slot.row[RegionIdxW-1:0]][match_slot.col[TypeIdxW-1:0]];
    end else if (fit_slot.hit) begin
      value = fit_q[fit_slot.row[RegionIdxW-1:0]][fit_slot.col[TypeIdxW-1:0]];
    end else if (guest_slot.hit) begin
      value = guest_q[guest_slot.row[RegionIdxW-1:0]];
    end else if (merge_slot.hit) begin
      value = merge_q[merge_slot.row[RegionIdxW-1:0]];
    end else if (dup_slot.hit) begin
      value = dup_q[dup_slot.row[RegionIdxW-1:0]];
    end else if (cap_slot.hit) begin
      value = cap_q[cap_slot.row[RegionIdxW-1:0]];
    end else if (32'(reg_req_i.addr) == AddrOverflow) begin
      value = overflow_q;
    end else if (32'(reg_req_i.addr) == AddrPageDrop) begin
      value = page_drop_q;
    end else if (32'(reg_req_i.addr) == AddrRecDrop) begin
      value = rec_drop_q;
    end else if (32'(reg_req_i.addr) == AddrUnrouted) begin
      value = unrouted_q;
    end else if (32'(reg_req_i.addr) == AddrRecWritten) begin
      value = rec_written_q;
    end else if (reg_req_i.addr == AddrSpySent) begin
      value = spy_sent_q;
    end else if (reg_req_i.addr == AddrSpyBusyDrop) begin
      value = spy_busy_drop_q;
    end else if (reg_req_i.addr == AddrSpySizeDrop) begin
      value = spy_size_drop_q;
    end else if (grant_slot.hit) begin
      is_grant = 1'b1;
    end else if (32'(reg_req_i.addr) == AddrClear) begin
      is_clear = 1'b1;
    end else begin
      hit = 1'b0;
    end
  end

  // one wait state: answer in the cycle after the request is seen, and once only
  assign take = reg_req_i.valid & !ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      err_q   <= 1'b0;
      clear_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= take;
      clear_q <= take & reg_req_i.write & is_clear & reg_req_i.wdata[0];
      if (take) begin
        if (!hit || reg_req_i.write) begin
          rdata_q <= '0;
        end else if (is_grant) begin
          rdata_q <= ApbDataW'(grant_q[grant_slot.row[TypeIdxW-1:0]]);
        end else begin
          rdata_q <= ApbDataW'(value);
        end
        err_q <= !hit | (reg_req_i.write & !is_clear);
      end
    end
  end

  assign reg_rsp_o = '{ready: ready_q, rdata: rdata_q, err: err_q};

  `GCT_ASSERT(ready_follows_request, ready_q |-> $past(reg_req_i.valid))
  `GCT_ASSERT(clear_with_ready, clear_q |-> ready_q)
  `GCT_ASSERT(counter_saturates,
              overflow_q == '1 && fmt_rpt_valid_i && !clear_q |=> overflow_q == '1)

  for (genvar s = 0; s < NumTypes; s++) begin : g_check_grant
    `GCT_ASSERT(grant_saturates,
                grant_q[s] == '1 && match_rpt_valid_i && !clear_q |=> grant_q[s] == '1)
  end

endmodule
