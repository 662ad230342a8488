module tb_monitor;

  import gct_pkg::*;

  localparam int unsigned NumTypes = NumSeedTypes;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam int unsigned NumCauses = 3;
  localparam int unsigned CntMax = (1 << CntW) - 1;
  localparam int unsigned TruncMax = (1 << TruncW) - 1;
  localparam longint unsigned GrantCntMax = (64'(1) << GrantCntW) - 1;
  localparam int unsigned GrantMax = (1 << GrantW) - 1;
  localparam int unsigned EventGrants = NumRegions * SeedsPerEngine / SeedsPerPass;
  localparam int unsigned GuestMax = NumTypes * SeedsPerEngine;
  localparam int unsigned MergeMax = GuestMax - 1;
  localparam int unsigned FifoWords = ReadoutFifoWords;
  localparam longint WatchdogCycles = 150_000;

  // report offsets from an event's cycle 0, most of them in the same slot phase so that
  // reports of different events meet in one cycle
  localparam int unsigned OffUnpack = WinUnpack;
  localparam int unsigned OffLnk = 84;
  localparam int unsigned OffRtr = 170;
  localparam int unsigned OffSeed = 242;
  localparam int unsigned OffMatch = 314;
  localparam int unsigned OffAdm = 386;
  localparam int unsigned OffDup = 674;
  localparam int unsigned OffSum = 720;
  localparam int unsigned OffFmt = 746;
  localparam int unsigned ReadyWindowStart = 20;
  localparam int unsigned ReadyWindowEnd = 60;

  // counter map
  localparam int unsigned AddrOverflow = 'h0E80;
  localparam int unsigned AddrPageDrop = 'h0E84;
  localparam int unsigned AddrRecDropped = 'h0E88;
  localparam int unsigned AddrUnrouted = 'h0E8C;
  localparam int unsigned AddrRecWritten = 'h0E90;
  localparam int unsigned AddrClear = 'h0F00;
  localparam int unsigned BaseGrant = 'h0F40;

  function automatic int unsigned addr_link(int l, int c);
    return 'h100 + 16 * l + 4 * c;
  endfunction
  function automatic int unsigned addr_port(int m);
    return 'h400 + 4 * m;
  endfunction
  function automatic int unsigned addr_budget(int m);
    return 'h500 + 4 * m;
  endfunction
  function automatic int unsigned addr_req(int unsigned base, int r, int s);
    return base + 64 * r + 4 * s;
  endfunction
  function automatic int unsigned addr_region(int unsigned base, int r);
    return base + 4 * r;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut inputs
  win_t                           win_unpack;
  reg_req_t                       reg_req;
  logic                           lnk_valid;
  logic         [       EvtW-1:0] lnk_event;
  link_err_t                      lnk_err       [  NumLinks];
  logic                           rtr_valid;
  logic         [       EvtW-1:0] rtr_event;
  logic         [     TruncW-1:0] rtr_port      [   NumMems];
  logic         [     TruncW-1:0] rtr_budget    [   NumMems];
  logic         [     TruncW-1:0] rtr_unrouted;
  logic                           seed_valid;
  logic         [       EvtW-1:0] seed_event;
  logic         [     TruncW-1:0] seed_pair     [NumRegions] [NumTypes];
  logic         [     TruncW-1:0] seed_sbuf     [NumRegions] [NumTypes];
  logic                           match_valid;
  logic         [       EvtW-1:0] match_event;
  logic         [     SeedIdxW:0] match_trunc   [NumRegions] [NumTypes];
  logic         [     GrantW-1:0] match_grants  [  NumTypes];
  logic                           adm_valid;
  logic         [       EvtW-1:0] adm_event;
  logic         [AdmitCountW-1:0] adm_guest     [NumRegions];
  logic         [AdmitCountW-1:0] adm_merge     [NumRegions];
  logic         [     SeedIdxW:0] adm_fit       [NumRegions] [NumTypes];
  logic                           dup_valid;
  logic         [       EvtW-1:0] dup_event;
  logic         [            6:0] dup_removed   [NumRegions];
  logic                           fmt_valid;
  logic         [       EvtW-1:0] fmt_event;
  logic         [            6:0] fmt_drop      [NumRegions];
  logic         [            6:0] fmt_overflow;
  logic         [            6:0] fmt_count;
  logic                           fmt_page_drop;
  logic         [       EvtW-1:0] sum_event;
  logic                           ro_tready;

  // dut outputs
  reg_rsp_t                       reg_rsp;
  logic                           irq;
  logic                           spy_irq;
  logic                           spy_busy;
  logic         [       EvtW-1:0] spy_event;
  trunc_flags_t                   sum_flags;
  logic                           ro_tvalid;
  logic         [   ReadoutW-1:0] ro_tdata;
  logic                           ro_tlast;

  gct_monitor #(
      .NumLinks  (NumLinks),
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .win_unpack_i      (win_unpack),
      .win_route_i       ('0),
      .win_format_i      ('0),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp),
      .irq_o             (irq),
      .spy_irq_o         (spy_irq),
      .link_stub_i       ('0),
      .link_stub_valid_i ('0),
      .link_frame_i      ('0),
      .link_frame_valid_i('0),
      .link_frame_kind_i ('0),
      .link_enable_i     ('1),
      .spy_select_i      ('0),
      .spy_tag_i         ('0),
      .spy_every_i       ('0),
      .spy_restart_i     (1'b0),
      .spy_busy_o        (spy_busy),
      .spy_event_o       (spy_event),
      .ob_we_i           (1'b0),
      .ob_waddr_i        ('0),
      .ob_wdata_i        ('0),
      .ob_wpage_i        ('0),
      .lnk_rpt_valid_i   (lnk_valid),
      .lnk_rpt_event_i   (lnk_event),
      .lnk_err_i         (lnk_err),
      .rtr_rpt_valid_i   (rtr_valid),
      .rtr_rpt_event_i   (rtr_event),
      .rtr_port_trunc_i  (rtr_port),
      .rtr_budget_trunc_i(rtr_budget),
      .rtr_unrouted_i    (rtr_unrouted),
      .seed_rpt_valid_i  (seed_valid),
      .seed_rpt_event_i  (seed_event),
      .seed_pair_trunc_i (seed_pair),
      .seed_sbuf_trunc_i (seed_sbuf),
      .match_rpt_valid_i (match_valid),
      .match_rpt_event_i (match_event),
      .match_trunc_i     (match_trunc),
      .match_grants_i    (match_grants),
      .adm_rpt_valid_i   (adm_valid),
      .adm_rpt_event_i   (adm_event),
      .adm_guest_i       (adm_guest),
      .adm_merge_i       (adm_merge),
      .adm_fit_trunc_i   (adm_fit),
      .dup_rpt_valid_i   (dup_valid),
      .dup_rpt_event_i   (dup_event),
      .dup_removed_i     (dup_removed),
      .fmt_rpt_valid_i   (fmt_valid),
      .fmt_rpt_event_i   (fmt_event),
      .fmt_region_drop_i (fmt_drop),
      .fmt_overflow_i    (fmt_overflow),
      .fmt_count_i       (fmt_count),
      .fmt_page_drop_i   (fmt_page_drop),
      .sum_event_i       (sum_event),
      .sum_flags_o       (sum_flags),
      .ro_tvalid_o       (ro_tvalid),
      .ro_tready_i       (ro_tready),
      .ro_tdata_o        (ro_tdata),
      .ro_tlast_o        (ro_tlast)
  );

  longint cycle = 0;

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, cycle);
    $fatal(1);
  endtask

  // one event as the other units report it
  typedef struct {
    logic [TagW-1:0]        tag;
    link_err_t              lnk[NumLinks];
    logic [TruncW-1:0]      port[NumMems];
    logic [TruncW-1:0]      budget[NumMems];
    logic [TruncW-1:0]      unrouted;
    logic [TruncW-1:0]      pair[NumRegions][NumTypes];
    logic [TruncW-1:0]      sbuf[NumRegions][NumTypes];
    logic [SeedIdxW:0]      match[NumRegions][NumTypes];
    logic [GrantW-1:0]      grants[NumTypes];
    logic [AdmitCountW-1:0] guest[NumRegions];
    logic [AdmitCountW-1:0] merge[NumRegions];
    logic [SeedIdxW:0]      fit[NumRegions][NumTypes];
    logic [6:0]             dup[NumRegions];
    logic [6:0]             region_drop[NumRegions];
    logic [6:0]             overflow;
    logic [6:0]             count;
    logic                   page_drop;
  } event_t;

  typedef enum int {
    R_UNPACK,
    R_LNK,
    R_RTR,
    R_SEED,
    R_MATCH,
    R_ADM,
    R_DUP,
    R_FMT,
    NumKinds
  } kind_e;

  event_t                       events           [int];
  int                           schedule         [NumKinds]     [longint];
  int                           sum_schedule     [longint];
  int                           inject_link      [longint];
  int                           inject_match     [longint];
  logic            [GrantW-1:0] injected_grants  [NumTypes];
  int                           flag_checks      [longint];
  int unsigned                  counters         [int unsigned];
  longint unsigned              grant_counts     [NumTypes];
  logic            [ReadoutW:0] expected_words   [       $];
  int unsigned                  fifo_used = 0;
  int unsigned                  drops = 0;
  int unsigned                  irq_pulses = 0;
  int unsigned                  records_out = 0;
  int unsigned                  words_out = 0;
  int unsigned                  flag_checked = 0;
  int                           next_event = 0;
  longint                       first_cycle;
  longint                       last_fmt = -1;
  bit                           heavy = 0;
  int unsigned                  ready_mode = 0;

  function automatic int unsigned sat(longint value, int unsigned max);
    return (value > max) ? max : int'(value);
  endfunction

  function automatic void count(int unsigned addr, int unsigned step);
    counters[addr] = sat(longint'(counters[addr]) + step, CntMax);
  endfunction

  function automatic void count_grants(int s, int unsigned step);
    grant_counts[s] += step;
    if (grant_counts[s] > GrantCntMax) grant_counts[s] = GrantCntMax;
  endfunction

  function automatic void clear_counters();
    foreach (counters[a]) counters[a] = 0;
    foreach (grant_counts[s]) grant_counts[s] = 0;
  endfunction

  function automatic void init_counters();
    for (int l = 0; l < NumLinks; l++)
    for (int c = 0; c < NumCauses; c++) counters[addr_link(l, c)] = 0;
    for (int m = 0; m < NumMems; m++) begin
      counters[addr_port(m)]   = 0;
      counters[addr_budget(m)] = 0;
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        counters[addr_req('h600, r, s)] = 0;
        counters[addr_req('h800, r, s)] = 0;
        counters[addr_req('hA00, r, s)] = 0;
        counters[addr_req('hC00, r, s)] = 0;
      end
      counters[addr_region('hE00, r)] = 0;
      counters[addr_region('hE20, r)] = 0;
      counters[addr_region('hE40, r)] = 0;
      counters[addr_region('hE60, r)] = 0;
    end
    counters[AddrOverflow]   = 0;
    counters[AddrPageDrop]   = 0;
    counters[AddrRecDropped] = 0;
    counters[AddrUnrouted]   = 0;
    counters[AddrRecWritten] = 0;
    foreach (grant_counts[s]) grant_counts[s] = 0;
  endfunction

  function automatic int unsigned sparse(int unsigned max);
    if (heavy) return max;
    return ($urandom_range(0, 3) == 0) ? $urandom_range(0, max) : 0;
  endfunction

  function automatic void new_event(longint start);
    event_t e;
    int n;
    n = next_event++;
    e.tag = TagW'($urandom);
    for (int l = 0; l < NumLinks; l++) begin
      e.lnk[l] = ($urandom_range(0, 7) == 0) ? link_err_t'($urandom_range(1, 7)) : '0;
    end
    for (int m = 0; m < NumMems; m++) begin
      e.port[m]   = TruncW'(sparse(TruncMax));
      e.budget[m] = TruncW'(sparse(TruncMax));
    end
    e.unrouted = TruncW'(sparse(TruncMax));
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        e.pair[r][s]  = TruncW'(sparse(TruncMax));
        e.sbuf[r][s]  = TruncW'(sparse(TruncMax));
        e.match[r][s] = 5'(sparse(31));
        e.fit[r][s]   = 5'(sparse(31));
      end
      e.guest[r]       = AdmitCountW'(sparse(GuestMax));
      e.merge[r]       = AdmitCountW'(sparse(MergeMax));
      e.dup[r]         = 7'(sparse(127));
      e.region_drop[r] = 7'(sparse(127));
    end
    for (int s = 0; s < NumTypes; s++) begin
      e.grants[s] = GrantW'(heavy ? GrantMax : $urandom_range(0, EventGrants));
    end
    e.overflow                          = 7'(sparse(127));
    e.count                             = 7'($urandom_range(0, MaxTracks));
    e.page_drop                         = $urandom_range(0, 7) == 0;
    events[n]                           = e;
    schedule[R_UNPACK][start+OffUnpack] = n;
    schedule[R_LNK][start+OffLnk]       = n;
    schedule[R_RTR][start+OffRtr]       = n;
    schedule[R_SEED][start+OffSeed]     = n;
    schedule[R_MATCH][start+OffMatch]   = n;
    schedule[R_ADM][start+OffAdm]       = n;
    schedule[R_DUP][start+OffDup]       = n;
    schedule[R_FMT][start+OffFmt]       = n;
    for (int k = 0; k < OffFmt - OffSum; k++) sum_schedule[start+OffSum+k] = n;
    last_fmt = start + OffFmt;
  endfunction

  // per-event totals, as the readout record and the header flags carry them
  typedef struct {
    int unsigned port;
    int unsigned budget;
    int unsigned pair;
    int unsigned sbuf;
    int unsigned match;
    int unsigned guest;
    int unsigned merge;
    int unsigned fit;
    int unsigned dup;
    int unsigned cap;
  } totals_t;

  function automatic totals_t totals_of(int n);
    totals_t t;
    event_t  e;
    longint  sum[10];
    e = events[n];
    foreach (sum[i]) sum[i] = 0;
    for (int m = 0; m < NumMems; m++) begin
      sum[0] += e.port[m];
      sum[1] += e.budget[m];
    end
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        sum[2] += e.pair[r][s];
        sum[3] += e.sbuf[r][s];
        sum[4] += e.match[r][s];
        sum[7] += e.fit[r][s];
      end
      sum[5] += e.guest[r];
      sum[6] += e.merge[r];
      sum[8] += e.dup[r];
      sum[9] += e.region_drop[r];
    end
    t.port   = sat(sum[0], CntMax);
    t.budget = sat(sum[1], CntMax);
    t.pair   = sat(sum[2], CntMax);
    t.sbuf   = sat(sum[3], CntMax);
    t.match  = sat(sum[4], CntMax);
    t.guest  = sat(sum[5], CntMax);
    t.merge  = sat(sum[6], CntMax);
    t.fit    = sat(sum[7], CntMax);
    t.dup    = sat(sum[8], CntMax);
    t.cap    = sat(sum[9], CntMax);
    return t;
  endfunction

  function automatic logic [5:0] flags_of(int n, bit with_output);
    totals_t t;
    t = totals_of(n);
    return {
      t.port != 0,
      t.budget != 0,
      (t.pair | t.sbuf) != 0,
      t.match != 0,
      t.fit != 0,
      with_output && (t.cap != 0 || events[n].overflow != 0)
    };
  endfunction

  // the record is kept or dropped by the words free when the formatter reports
  function automatic void record_of(int n);
    event_t e;
    totals_t t;
    logic [NumLinks-1:0] mask;
    logic [ReadoutW-1:0] words[4];
    e = events[n];
    t = totals_of(n);
    for (int l = 0; l < NumLinks; l++) mask[l] = |e.lnk[l];
    words[0] = {
      4'h1, e.tag, EvtW'(n), mask, e.page_drop ? 8'd0 : 8'(e.count), 2'b00, flags_of(n, 1)
    };
    words[1] = {16'(t.port), 16'(t.budget), 16'(t.pair), 16'(t.sbuf)};
    words[2] = {16'(t.match), 16'(t.guest), 16'(t.merge), 16'(t.fit)};
    words[3] = {16'(t.dup), 16'(t.cap), 16'(e.overflow), 15'(e.unrouted), e.page_drop};
    if (FifoWords - fifo_used < ReadoutRecordWords) begin
      drops++;
      count(AddrRecDropped, 1);
      return;
    end
    fifo_used += ReadoutRecordWords;
    count(AddrRecWritten, 1);
    for (int w = 0; w < 4; w++) expected_words.push_back({w == 3, words[w]});
  endfunction

  // drive the inputs of the coming cycle and count what they report
  function automatic void drive_reports();
    win_unpack = '0;
    win_unpack.desc = desc_t'($bits(desc_t)'({$urandom, $urandom}));
    lnk_valid = 1'b0;
    lnk_event = EvtW'($urandom);
    rtr_valid = 1'b0;
    rtr_event = EvtW'($urandom);
    seed_valid = 1'b0;
    seed_event = EvtW'($urandom);
    match_valid = 1'b0;
    match_event = EvtW'($urandom);
    adm_valid = 1'b0;
    adm_event = EvtW'($urandom);
    dup_valid = 1'b0;
    dup_event = EvtW'($urandom);
    fmt_valid = 1'b0;
    fmt_event = EvtW'($urandom);
    for (int l = 0; l < NumLinks; l++) lnk_err[l] = link_err_t'($urandom);
    for (int m = 0; m < NumMems; m++) begin
      rtr_port[m]   = TruncW'($urandom);
      rtr_budget[m] = TruncW'($urandom);
    end
    rtr_unrouted = TruncW'($urandom);
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        seed_pair[r][s]   = TruncW'($urandom);
        seed_sbuf[r][s]   = TruncW'($urandom);
        match_trunc[r][s] = 5'($urandom);
        adm_fit[r][s]     = 5'($urandom);
      end
      adm_guest[r]   = AdmitCountW'($urandom);
      adm_merge[r]   = AdmitCountW'($urandom);
      dup_removed[r] = 7'($urandom);
      fmt_drop[r]    = 7'($urandom);
    end
    for (int s = 0; s < NumTypes; s++) match_grants[s] = GrantW'($urandom);
    fmt_overflow = 7'($urandom);
    fmt_count = 7'($urandom);
    fmt_page_drop = 1'($urandom);

    if (schedule[R_UNPACK].exists(cycle)) begin
      int n;
      n = schedule[R_UNPACK][cycle];
      win_unpack.start = 1'b1;
      win_unpack.desc = '{
          valid: 1'b1,
          number: EvtW'(n),
          tag: events[n].tag,
          bank: 1'b0,
          spy: 1'b0,
          link_err: '0
      };
    end
    if (schedule[R_LNK].exists(cycle)) begin
      int n;
      n = schedule[R_LNK][cycle];
      lnk_valid = 1'b1;
      lnk_event = EvtW'(n);
      lnk_err = events[n].lnk;
      for (int l = 0; l < NumLinks; l++) begin
        count(addr_link(l, 0), events[n].lnk[l].hdr);
        count(addr_link(l, 1), events[n].lnk[l].crc);
        count(addr_link(l, 2), events[n].lnk[l].frame);
      end
    end
    if (schedule[R_RTR].exists(cycle)) begin
      int n;
      n = schedule[R_RTR][cycle];
      rtr_valid = 1'b1;
      rtr_event = EvtW'(n);
      rtr_port = events[n].port;
      rtr_budget = events[n].budget;
      rtr_unrouted = events[n].unrouted;
      for (int m = 0; m < NumMems; m++) begin
        count(addr_port(m), events[n].port[m]);
        count(addr_budget(m), events[n].budget[m]);
      end
      count(AddrUnrouted, events[n].unrouted);
    end
    if (schedule[R_SEED].exists(cycle)) begin
      int n;
      n = schedule[R_SEED][cycle];
      seed_valid = 1'b1;
      seed_event = EvtW'(n);
      seed_pair = events[n].pair;
      seed_sbuf = events[n].sbuf;
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) begin
          count(addr_req('h600, r, s), events[n].pair[r][s]);
          count(addr_req('h800, r, s), events[n].sbuf[r][s]);
        end
      end
    end
    if (schedule[R_MATCH].exists(cycle)) begin
      int n;
      n = schedule[R_MATCH][cycle];
      match_valid = 1'b1;
      match_event = EvtW'(n);
      match_trunc = events[n].match;
      match_grants = events[n].grants;
      for (int r = 0; r < NumRegions; r++)
      for (int s = 0; s < NumTypes; s++) count(addr_req('hA00, r, s), events[n].match[r][s]);
      for (int s = 0; s < NumTypes; s++) count_grants(s, events[n].grants[s]);
    end
    if (schedule[R_ADM].exists(cycle)) begin
      int n;
      n = schedule[R_ADM][cycle];
      adm_valid = 1'b1;
      adm_event = EvtW'(n);
      adm_guest = events[n].guest;
      adm_merge = events[n].merge;
      adm_fit = events[n].fit;
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) count(addr_req('hC00, r, s), events[n].fit[r][s]);
        count(addr_region('hE00, r), events[n].guest[r]);
        count(addr_region('hE20, r), events[n].merge[r]);
      end
    end
    if (schedule[R_DUP].exists(cycle)) begin
      int n;
      n = schedule[R_DUP][cycle];
      dup_valid = 1'b1;
      dup_event = EvtW'(n);
      dup_removed = events[n].dup;
      for (int r = 0; r < NumRegions; r++) count(addr_region('hE40, r), events[n].dup[r]);
    end
    if (schedule[R_FMT].exists(cycle)) begin
      int n;
      n = schedule[R_FMT][cycle];
      fmt_valid = 1'b1;
      fmt_event = EvtW'(n);
      fmt_drop = events[n].region_drop;
      fmt_overflow = events[n].overflow;
      fmt_count = events[n].count;
      fmt_page_drop = events[n].page_drop;
      for (int r = 0; r < NumRegions; r++) count(addr_region('hE60, r), events[n].region_drop[r]);
      count(AddrOverflow, events[n].overflow);
      count(AddrPageDrop, events[n].page_drop);
      record_of(n);
    end
    if (inject_link.exists(cycle) && !lnk_valid) begin
      lnk_valid = 1'b1;
      lnk_event = EvtW'($urandom);
      for (int l = 0; l < NumLinks; l++) lnk_err[l] = '0;
      lnk_err[inject_link[cycle]].hdr = 1'b1;
      count(addr_link(inject_link[cycle], 0), 1);
      inject_link.delete(cycle);
    end
    if (inject_match.exists(cycle) && !match_valid) begin
      match_valid = 1'b1;
      match_event = EvtW'($urandom);
      for (int r = 0; r < NumRegions; r++) begin
        for (int s = 0; s < NumTypes; s++) match_trunc[r][s] = '0;
      end
      for (int s = 0; s < NumTypes; s++) count_grants(s, match_grants[s]);
      injected_grants = match_grants;
      inject_match.delete(cycle);
    end
    for (int k = 0; k < NumKinds; k++) schedule[k].delete(cycle);

    sum_event = EvtW'($urandom);
    if (sum_schedule.exists(cycle)) begin
      sum_event = EvtW'(sum_schedule[cycle]);
      flag_checks[cycle+1] = sum_schedule[cycle];
      sum_schedule.delete(cycle);
    end
  endfunction

  // readout ready, only inside a window of the slot away from the formatter reports
  function automatic logic ready_now();
    longint phase;
    phase = (cycle - first_cycle - OffFmt) % SlotCycles;
    if (phase < 0) phase += SlotCycles;
    case (ready_mode)
      0: return 1'b1;
      1: return 1'b0;
      default:
      return (phase >= ReadyWindowStart && phase <= ReadyWindowEnd) && ($urandom_range(0, 1) == 1);
    endcase
  endfunction

  always @(negedge clk) begin
    drive_reports();
    ro_tready = ready_now();
  end

  // checks on the cycle that just ended
  logic              held_valid = 1'b0;
  logic [ReadoutW:0] held_word;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) fail("watchdog");
    if (!rst_n) begin
      if (cycle > 0 && (ro_tvalid || irq || reg_rsp.ready)) fail("output active in reset");
      held_valid <= 1'b0;
    end else begin
      if (held_valid && (!ro_tvalid || {ro_tlast, ro_tdata} !== held_word)) begin
        fail("readout word changed while stalled");
      end
      held_valid <= ro_tvalid && !ro_tready;
      held_word  <= {ro_tlast, ro_tdata};
      if (ro_tvalid && ro_tready) begin
        logic [ReadoutW:0] want;
        if (expected_words.size() == 0) fail("readout word not expected");
        want = expected_words.pop_front();
        if ({ro_tlast, ro_tdata} !== want) begin
          fail($sformatf(
               "readout word %0d: %0d %016h, expected %0d %016h",
               words_out,
               ro_tlast,
               ro_tdata,
               want[ReadoutW],
               want[ReadoutW-1:0]
               ));
        end
        fifo_used--;
        words_out++;
        if (ro_tlast) records_out++;
      end
      if (reg_req.valid && reg_rsp.ready && reg_req.write && 32'(reg_req.addr) == AddrClear
          && reg_req.wdata[0]) begin
        clear_counters();
      end
      if (spy_irq !== 1'b0 || spy_busy !== 1'b0 || spy_event !== '0) begin
        fail("spy capture active with no rule enabled");
      end
      if (irq) begin
        irq_pulses++;
        if (irq_pulses > drops) fail("interrupt without a dropped record");
      end
      if (flag_checks.exists(cycle)) begin
        if (sum_flags !== trunc_flags_t'(flags_of(flag_checks[cycle], 0))) begin
          fail($sformatf(
               "sum flags %06b for event %0d, expected %06b",
               sum_flags,
               flag_checks[cycle],
               flags_of(
                   flag_checks[cycle], 0
               )
               ));
        end
        flag_checked++;
        flag_checks.delete(cycle);
      end
    end
    cycle <= cycle + 1;
  end

  // register bus, as the apb slave drives it
  int unsigned reg_reads = 0;

  task automatic reg_access(input logic write, input int unsigned addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: ApbAddrW'(addr), wdata: wdata};
    @(posedge clk);
    if (reg_rsp.ready) fail("register answer without a wait state");
    @(posedge clk);
    if (!reg_rsp.ready) fail($sformatf("no register answer for %04h", addr));
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
    @(negedge clk);
    reg_req = '{valid: 1'b0, write: 1'($urandom), addr: ApbAddrW'($urandom), wdata: $urandom};
  endtask

  task automatic read_counter(input int unsigned addr, input int unsigned expected);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b0, addr, '0, rdata, err);
    reg_reads++;
    if (err || rdata !== expected) begin
      fail($sformatf("counter %04h reads %0d err %0d, expected %0d", addr, rdata, err, expected));
    end
  endtask

  task automatic read_grant_counter(input int s);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b0, BaseGrant + 4 * s, '0, rdata, err);
    reg_reads++;
    if (err || 64'(rdata) !== grant_counts[s]) begin
      fail($sformatf(
           "grant counter %0d reads %0d err %0d, expected %0d", s, rdata, err, grant_counts[s]));
    end
  endtask

  task automatic read_all_counters();
    foreach (counters[a]) read_counter(a, counters[a]);
    for (int s = 0; s < NumTypes; s++) read_grant_counter(s);
  endtask

  // Grant counters start close to their limit, because reaching it by reports would take tens of
  // millions of events. The value is written between events and kept by the counter.
  task automatic preload_grants(input longint unsigned below_max);
    @(posedge clk);
    for (int s = 0; s < NumTypes; s++) begin
      grant_counts[s] = GrantCntMax - below_max - longint'(s);
      u_dut.u_counters.grant_q[s] = GrantCntW'(grant_counts[s]);
    end
  endtask

  // events one slot apart, in the slot phase of first_cycle
  task automatic run_events(input int unsigned n);
    while ((cycle + 1 - first_cycle) % SlotCycles != 0) @(posedge clk);
    for (int k = 0; k < int'(n); k++) begin
      new_event(cycle + 1);
      repeat (SlotCycles) @(posedge clk);
    end
  endtask

  task automatic drain();
    while (cycle <= last_fmt + 20) @(posedge clk);
  endtask

  task automatic reset_idle();
    for (int k = 0; k < NumKinds; k++) schedule[k].delete();
    sum_schedule.delete();
    flag_checks.delete();
    expected_words.delete();
    events.delete();
    fifo_used = 0;
    drops = 0;
    irq_pulses = 0;
    init_counters();
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    longint clear_cycle;
    int unsigned spy_counters[3] = '{AddrSpySent, AddrSpyBusyDrop, AddrSpySizeDrop};

    reg_req   = '0;
    ro_tready = 1'b1;
    init_counters();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    first_cycle = cycle + 1;

    // counters and records with the stream always ready
    ready_mode = 0;
    run_events(30);
    drain();
    read_all_counters();
    if (drops != 0) fail("records dropped with the stream ready");
    $display("%0d records, %0d counters checked", records_out, counters.size());

    // unmapped counter addresses and writes
    reg_access(1'b0, 'h010C, '0, rdata, err);
    if (!err || rdata !== '0) fail("read of link cause 3");
    reg_access(1'b0, 'h0600 + 4 * NumTypes, '0, rdata, err);
    if (!err) fail("read of a seed type that is not built");
    foreach (spy_counters[k]) begin
      reg_access(1'b0, spy_counters[k], '0, rdata, err);
      if (err || rdata !== '0) fail($sformatf("read of spy counter %04h while spy capture is off", spy_counters[k]));
      reg_access(1'b1, spy_counters[k], 32'h0, rdata, err);
      if (!err) fail($sformatf("write to spy counter %04h", spy_counters[k]));
    end
    reg_access(1'b0, 'h0EA0, '0, rdata, err);
    if (!err) fail("read above the last counter");
    reg_access(1'b1, addr_port(3), 32'h0, rdata, err);
    if (!err) fail("write to a counter");
    reg_access(1'b0, BaseGrant + 4 * NumTypes, '0, rdata, err);
    if (!err || rdata !== '0) fail("read of a grant counter of a seed type that is not built");
    reg_access(1'b1, BaseGrant, 32'h0, rdata, err);
    if (!err) fail("write to a grant counter");
    read_counter(addr_port(3), counters[addr_port(3)]);

    // a clear wins over an increment in its own cycle, the next cycle counts
    fork
      reg_access(1'b1, AddrClear, 32'h1, rdata, err);
      begin
        @(negedge clk);
        clear_cycle = cycle + 1;
        inject_link[clear_cycle] = 5;
        inject_link[clear_cycle+1] = 7;
        inject_match[clear_cycle] = 1;
        inject_match[clear_cycle+1] = 1;
      end
    join
    if (err) fail("counter clear refused");
    repeat (4) @(posedge clk);
    if (counters[addr_link(5, 0)] != 0 || counters[addr_link(7, 0)] != 1) fail("clear model");
    foreach (grant_counts[s]) begin
      if (grant_counts[s] != longint'(injected_grants[s])) fail("grant clear model");
    end
    read_all_counters();
    $display("clear done");

    // long backpressure, records beyond the fifo are dropped whole
    ready_mode = 1;
    run_events(28);
    drain();
    if (drops != 12) fail($sformatf("%0d records dropped under backpressure, expected 12", drops));
    ready_mode = 2;
    run_events(40);
    drain();
    ready_mode = 1;
    run_events(40);
    ready_mode = 2;
    run_events(30);
    drain();
    if (drops <= 12) fail($sformatf("only %0d records dropped", drops));
    ready_mode = 0;
    repeat (200) @(posedge clk);
    if (expected_words.size() != 0) fail("records left in the fifo");
    if (irq_pulses != drops) fail("interrupt pulses differ from drops");
    read_all_counters();
    $display("backpressure done, %0d records out, %0d dropped", records_out, drops);

    // saturation of counters and of per-event totals, the grant counters of type 0 reaching
    // their limit exactly
    preload_grants(3 * GrantMax);
    read_all_counters();
    heavy = 1;
    run_events(34);
    drain();
    heavy = 0;
    read_all_counters();
    if (counters[addr_port(0)] != CntMax || counters[AddrUnrouted] != CntMax) begin
      fail("saturation not reached");
    end
    foreach (grant_counts[s]) begin
      if (grant_counts[s] != GrantCntMax) fail("grant counter saturation not reached");
    end
    $display("saturation done");

    // clear with reports in the cycles around it
    run_events(3);
    fork
      reg_access(1'b1, AddrClear, 32'h1, rdata, err);
      begin
        @(negedge clk);
        clear_cycle = cycle + 1;
      end
    join
    drain();
    read_all_counters();
    $display("clear under traffic at %0d", clear_cycle);

    // reset in mid-traffic, then a counter access in the first cycle after reset
    run_events(10);
    repeat (100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    reset_idle();
    repeat (5) @(posedge clk);
    fork
      reg_access(1'b0, addr_port(0), '0, rdata, err);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (err || rdata !== '0) fail("counter after reset");
    first_cycle = cycle + 1;
    ready_mode  = 2;
    run_events(20);
    drain();
    ready_mode = 0;
    repeat (200) @(posedge clk);
    read_all_counters();
    if (expected_words.size() != 0) fail("records left after reset");

    $display("PASS tb_monitor, %0d records out, %0d dropped, %0d flag checks, %0d counter reads",
             records_out, drops, flag_checked, reg_reads);
    $finish;
  end

endmodule
