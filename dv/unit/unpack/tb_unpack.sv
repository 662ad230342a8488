module tb_unpack;
  import gct_pkg::*;

  localparam int unsigned NL = gct_pkg::NumLinks;
  localparam int NumSlots = 26;
  localparam int FirstT0 = 12;
  localparam int LastCycle = FirstT0 + NumSlots * SlotCycles + WinRoute + SlotCycles + 16;
  localparam int ReportDeadline = 84;
  localparam int unsigned RandomSeed = 32'h2545_F491;

  `include "unit/unpack/unpack_bench.svh"

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic stub_word_t rnd_stub();
    return {rnd(), rnd()};
  endfunction

  // stimulus, one set of words per slot, link and slot cycle
  stub_word_t              st_stub     [NumSlots] [NL] [SlotCycles];
  bit                      st_sv       [NumSlots] [NL] [SlotCycles];
  bit         [FrameW-1:0] st_frame    [NumSlots] [NL] [SlotCycles];
  bit                      st_fv       [NumSlots] [NL] [SlotCycles];
  bit                      st_kind     [NumSlots] [NL] [SlotCycles];
  bit         [    NL-1:0] st_enable   [NumSlots];
  bit         [ LinkW-1:0] st_threshold[NumSlots];
  string                   st_note     [NumSlots] [NL];

  // expected per slot
  bit                      slot_valid  [NumSlots];
  bit         [  TagW-1:0] slot_tag    [NumSlots];
  link_err_t               exp_err     [NumSlots] [NL];
  bit                      exp_pass    [NumSlots] [NL];

  function automatic int t0_of(int s);
    return FirstT0 + s * SlotCycles;
  endfunction

  // frame builders
  function automatic void clear_link(int s, int l);
    for (int c = 0; c < SlotCycles; c++) begin
      st_stub[s][l][c]  = rnd_stub();
      st_sv[s][l][c]    = 1'b0;
      st_frame[s][l][c] = rnd();
      st_fv[s][l][c]    = 1'b0;
      st_kind[s][l][c]  = rnd() % 2;
    end
    st_note[s][l] = "idle";
  endfunction

  function automatic logic [31:0] frame_crc(int s, int l, int upto);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    crc = crc_word(crc, {32'h0, st_frame[s][l][0]}, 32);
    for (int c = 0; c <= upto; c++) begin
      if (st_sv[s][l][c]) crc = crc_word(crc, st_stub[s][l][c], 64);
    end
    return crc;
  endfunction

  // header in cycle 0, stubs with the given density, trailer at or after the last stub
  function automatic void good_frame(int s, int l, logic [TagW-1:0] tag, int density, int trailer);
    int last;
    clear_link(s, l);
    st_fv[s][l][0]    = 1'b1;
    st_kind[s][l][0]  = FRAME_HEADER;
    st_frame[s][l][0] = {rnd() % (1 << (FrameW - TagW)), tag};
    last = 0;
    for (int c = 0; c < SlotCycles; c++) begin
      if (rnd_range(1, 100) <= density && (trailer < 0 || c <= trailer)) begin
        st_sv[s][l][c] = 1'b1;
        last = c;
      end
    end
    if (trailer < 0) trailer = rnd_range((last > 1) ? last : 1, SlotCycles - 1);
    st_fv[s][l][trailer]    = 1'b1;
    st_kind[s][l][trailer]  = FRAME_TRAILER;
    st_frame[s][l][trailer] = frame_crc(s, l, trailer);
    st_note[s][l] = "good";
  endfunction

  function automatic int trailer_of(int s, int l);
    for (int c = 0; c < SlotCycles; c++) begin
      if (st_fv[s][l][c] && st_kind[s][l][c] == FRAME_TRAILER) return c;
    end
    return -1;
  endfunction

  function automatic int free_frame_cycle(int s, int l, int lo, int hi);
    for (int tries = 0; tries < 200; tries++) begin
      int c;
      c = rnd_range(lo, hi);
      if (!st_fv[s][l][c]) return c;
    end
    return -1;
  endfunction

  // a sender with another tag, so the trailer still matches
  function automatic void retag(int s, int l, logic [TagW-1:0] tag);
    int t;
    st_frame[s][l][0][TagW-1:0] = tag;
    t = trailer_of(s, l);
    if (t > 0) st_frame[s][l][t] = frame_crc(s, l, t);
  endfunction

  // one random fault on a good frame
  function automatic void add_fault(int s, int l, int kind);
    int t;
    int c;
    t = trailer_of(s, l);
    case (kind)
      0: begin
        c = rnd_range(0, t);
        st_stub[s][l][c] = st_stub[s][l][c] ^ (64'h1 << rnd_range(0, 63));
        st_sv[s][l][c] = 1'b1;
        st_note[s][l] = "crc (stub)";
      end
      1: begin
        st_frame[s][l][t] = st_frame[s][l][t] ^ (32'h1 << rnd_range(0, 31));
        st_note[s][l] = "crc (trailer)";
      end
      2: begin
        st_fv[s][l][0] = 1'b0;
        st_note[s][l]  = "missing header";
      end
      3: begin
        retag(s, l, st_frame[s][l][0][TagW-1:0] ^ TagW'(rnd_range(1, (1 << TagW) - 1)));
        st_note[s][l] = "wrong tag";
      end
      4: begin
        c = free_frame_cycle(s, l, 1, SlotCycles - 1);
        if (c > 0) begin
          st_fv[s][l][c]    = 1'b1;
          st_kind[s][l][c]  = FRAME_HEADER;
          st_frame[s][l][c] = st_frame[s][l][0];
        end
        st_note[s][l] = "second header";
      end
      5: begin
        c = free_frame_cycle(s, l, 1, SlotCycles - 1);
        if (c > 0) begin
          st_fv[s][l][c]    = 1'b1;
          st_kind[s][l][c]  = FRAME_TRAILER;
          st_frame[s][l][c] = st_frame[s][l][t];
        end
        st_note[s][l] = "second trailer";
      end
      6: begin
        st_fv[s][l][t] = 1'b0;
        st_note[s][l]  = "no trailer";
      end
      7: begin
        if (t < SlotCycles - 1) begin
          c = rnd_range(t + 1, SlotCycles - 1);
          st_sv[s][l][c] = 1'b1;
        end
        st_note[s][l] = "stub after trailer";
      end
      default: begin
        st_fv[s][l][0]   = 1'b1;
        st_kind[s][l][0] = FRAME_TRAILER;
        st_note[s][l]    = "trailer in cycle 0";
      end
    endcase
  endfunction

  // closed-form expectations
  function automatic vote_t model_vote(bit [NL-1:0] enable, bit [LinkW-1:0] threshold, bit fv[NL],
                                       bit kind[NL], bit [FrameW-1:0] frame[NL]);
    vote_t v;
    int need;
    v    = '0;
    need = (threshold == 0) ? 1 : int'(threshold);
    for (int i = 0; i < NL; i++) begin
      int agree;
      if (!(enable[i] && fv[i] && kind[i] == FRAME_HEADER)) continue;
      agree = 0;
      for (int j = 0; j < NL; j++) begin
        if (enable[j] && fv[j] && kind[j] == FRAME_HEADER && frame[j][TagW-1:0] == frame[i][TagW-1:0])
          agree++;
      end
      if (agree >= need) begin
        v.found = 1'b1;
        v.tag   = frame[i][TagW-1:0];
        break;
      end
    end
    return v;
  endfunction

  function automatic void model_link(int s, int l);
    bit late_header;
    int trailers;
    int first_trailer;
    bit late_stub;
    logic [31:0] crc;
    link_err_t err;
    late_header   = 1'b0;
    trailers      = 0;
    first_trailer = -1;
    late_stub     = 1'b0;
    for (int c = 0; c < SlotCycles; c++) begin
      if (first_trailer >= 0 && st_sv[s][l][c]) late_stub = 1'b1;
      if (c > 0 && st_fv[s][l][c] && st_kind[s][l][c] == FRAME_HEADER) late_header = 1'b1;
      if (st_fv[s][l][c] && st_kind[s][l][c] == FRAME_TRAILER) begin
        trailers++;
        if (first_trailer < 0) first_trailer = c;
      end
    end
    err.hdr = !(st_fv[s][l][0] && st_kind[s][l][0] == FRAME_HEADER
                && st_frame[s][l][0][TagW-1:0] == slot_tag[s]);
    err.frame = trailers == 0 || late_header || trailers > 1 || late_stub;
    err.crc = 1'b0;
    if (first_trailer >= 0) begin
      crc = 32'hFFFF_FFFF;
      if (st_fv[s][l][0] && st_kind[s][l][0] == FRAME_HEADER) begin
        crc = crc_word(crc, {32'h0, st_frame[s][l][0]}, 32);
      end
      for (int c = 0; c <= first_trailer; c++) begin
        if (st_sv[s][l][c]) crc = crc_word(crc, st_stub[s][l][c], 64);
      end
      err.crc = crc != st_frame[s][l][first_trailer];
    end
    if (!st_enable[s][l]) err = '0;
    exp_err[s][l]  = err;
    exp_pass[s][l] = st_enable[s][l] && err == '0;
  endfunction

  function automatic void model_slot(int s);
    bit fv[NL];
    bit kind[NL];
    bit [FrameW-1:0] frame[NL];
    vote_t v;
    for (int l = 0; l < NL; l++) begin
      fv[l]    = st_fv[s][l][0];
      kind[l]  = st_kind[s][l][0];
      frame[l] = st_frame[s][l][0];
    end
    v = model_vote(st_enable[s], st_threshold[s], fv, kind, frame);
    slot_valid[s] = v.found;
    slot_tag[s] = v.tag;
    for (int l = 0; l < NL; l++) model_link(s, l);
  endfunction

  // slot plans
  function automatic void plan_slot(int s);
    logic [TagW-1:0] tag;
    tag = rnd() % (1 << TagW);
    st_enable[s]    = '1;
    st_threshold[s] = 5'd13;
    for (int l = 0; l < NL; l++) good_frame(s, l, tag, 40, -1);
    case (s)
      1: begin
        // every link full, trailer with the last stub
        for (int l = 0; l < NL; l++) good_frame(s, l, tag, 100, SlotCycles - 1);
      end
      2: begin
        // crc error in the last word of a full link
        for (int l = 0; l < NL; l++) good_frame(s, l, tag, 100, SlotCycles - 1);
        st_stub[s][9][SlotCycles-1] = st_stub[s][9][SlotCycles-1] ^ (64'h1 << rnd_range(0, 63));
        st_note[s][9] = "crc in last word of a full link";
      end
      3: begin
        // one fault per link, late stubs on the good links
        for (int l = 0; l < NL; l++) good_frame(s, l, tag, 60, SlotCycles - 1);
        retag(s, 0, tag ^ 12'h008);
        st_note[s][0] = "wrong tag on the lowest link";
        add_fault(s, 2, 2);
        add_fault(s, 4, 4);
        st_fv[s][6][SlotCycles-1] = 1'b0;
        st_fv[s][6][40]           = 1'b1;
        st_kind[s][6][40]         = FRAME_TRAILER;
        st_frame[s][6][40]        = frame_crc(s, 6, 40);
        st_note[s][6]             = "stub after trailer";
        add_fault(s, 8, 6);
        add_fault(s, 10, 5);
        add_fault(s, 12, 1);
        add_fault(s, 14, 8);
        st_enable[s][16] = 1'b0;
        retag(s, 16, ~tag);
        st_note[s][16]   = "disabled, wrong tag";
        st_enable[s][17] = 1'b0;
        st_note[s][17]   = "disabled, good frame";
        // trailer with the last stub, ahead of cycle 71
        good_frame(s, 18, tag, 0, 50);
        st_sv[s][18][50]    = 1'b1;
        st_frame[s][18][50] = frame_crc(s, 18, 50);
        st_note[s][18] = "trailer in the cycle of the last stub";
        // missing header replaced by a late one
        st_fv[s][20][0] = 1'b0;
        st_fv[s][20][1] = 1'b1;
        st_kind[s][20][1] = FRAME_HEADER;
        st_frame[s][20][1] = st_frame[s][20][0];
        st_note[s][20] = "header in cycle 1";
      end
      4: begin
        // empty slot, garbage everywhere
        for (int l = 0; l < NL; l++) begin
          clear_link(s, l);
          for (int c = 0; c < SlotCycles; c++) begin
            st_sv[s][l][c] = rnd() % 2;
            st_fv[s][l][c] = (rnd() % 4) == 0;
          end
        end
      end
      6: begin
        // threshold reached exactly
        for (int l = 13; l < NL; l++) begin
          st_fv[s][l][0] = 1'b0;
          st_note[s][l]  = "no header";
        end
      end
      7: begin
        // one short of the threshold
        for (int l = 12; l < NL; l++) retag(s, l, tag ^ TagW'(l));
      end
      8: begin
        // threshold 0 acts as 1, every link on its own tag
        st_threshold[s] = 5'd0;
        for (int l = 0; l < NL; l++) good_frame(s, l, tag ^ TagW'(l * 7), 30, -1);
        st_fv[s][0][0] = 1'b0;
      end
      9: begin
        // a disabled link does not count towards the threshold
        st_threshold[s] = 5'd5;
        for (int l = 3; l < 7; l++) good_frame(s, l, tag ^ 12'h5A5, 30, -1);
        st_fv[s][0][0]  = 1'b0;
        st_enable[s][1] = 1'b0;
        retag(s, 1, tag ^ 12'h5A5);
        retag(s, 2, tag ^ 12'h0F0);
      end
      10: begin
        // spurious header on one link in the middle of the slot
        add_fault(s, 5, 4);
        st_fv[s][19][0] = 1'b0;
        st_fv[s][19][33] = 1'b1;
        st_kind[s][19][33] = FRAME_HEADER;
        st_frame[s][19][33] = {20'h0, tag};
        st_note[s][19] = "spurious header in cycle 33";
      end
      11: begin
        // every link disabled but the majority
        st_enable[s] = '0;
        for (int l = 4; l < 17; l++) st_enable[s][l] = 1'b1;
      end
      12, 13: begin
        // empty slots in a row, n and n + 3 share a page
        for (int l = 0; l < NL; l++) st_fv[s][l][0] = 1'b0;
      end
      default: begin
        if (s > 13) begin
          for (int l = 0; l < NL; l++) begin
            good_frame(s, l, tag, rnd_range(0, 100), -1);
            if (rnd_range(1, 100) <= 20) add_fault(s, l, rnd_range(0, 8));
            if (rnd_range(1, 100) <= 5) st_enable[s][l] = 1'b0;
          end
          st_threshold[s] = 5'(rnd_range(2, 12));
        end
      end
    endcase
  endfunction

  // drive and check, cycle by cycle
  vote_t exp_vote[LastCycle + 8];
  int    report_slot = 0;
  int    errors = 0;

  function automatic int slot_of(int k);
    if (k < FirstT0) return -1;
    return (k - FirstT0) / SlotCycles;
  endfunction

  task automatic drive(int k);
    int s;
    int c;
    bit fv[NL];
    bit kind[NL];
    bit [FrameW-1:0] frame[NL];
    s                = slot_of(k);
    c                = (s < 0) ? 0 : (k - FirstT0) % SlotCycles;
    link_stub        = '0;
    link_stub_valid  = '0;
    link_frame       = '0;
    link_frame_valid = '0;
    link_frame_kind  = '0;
    link_enable      = '1;
    align_threshold  = 5'd13;
    if (s >= 0 && s < NumSlots) begin
      link_enable     = st_enable[s];
      align_threshold = st_threshold[s];
      for (int l = 0; l < NL; l++) begin
        link_stub[l]        = st_stub[s][l][c];
        link_stub_valid[l]  = st_sv[s][l][c];
        link_frame[l]       = st_frame[s][l][c];
        link_frame_valid[l] = st_fv[s][l][c];
        link_frame_kind[l]  = st_kind[s][l][c];
      end
    end
    for (int l = 0; l < NL; l++) begin
      fv[l]    = link_frame_valid[l];
      kind[l]  = link_frame_kind[l];
      frame[l] = link_frame[l];
    end
    if (k >= 0) exp_vote[k] = model_vote(link_enable, align_threshold, fv, kind, frame);

    // control unit stand-in
    win_unpack = '0;
    win_route  = '0;
    for (int e = 0; e < NumSlots; e++) begin
      if (!slot_valid[e]) continue;
      if (k == t0_of(e) + WinUnpack) begin
        win_unpack.start       = 1'b1;
        win_unpack.desc.valid  = 1'b1;
        win_unpack.desc.number = EvtW'(e);
        win_unpack.desc.tag    = slot_tag[e];
        win_unpack.desc.bank   = rnd() % 2;
      end
      if (k == t0_of(e) + WinRoute) begin
        win_route.start       = 1'b1;
        win_route.desc.valid  = 1'b1;
        win_route.desc.number = EvtW'(e);
        win_route.desc.tag    = slot_tag[e];
      end
    end
  endtask

  function automatic void fail(string what);
    $display("FAIL %s", what);
    errors++;
  endfunction

  task automatic check(int k);
    vote_t want;
    int replay_slot;
    int rc;

    // vote
    want = (k >= VoteLatency) ? exp_vote[k-VoteLatency] : '0;
    if (vote.found !== want.found || (want.found && vote.tag !== want.tag)) begin
      fail($sformatf(
           "vote in cycle %0d: got %0d/%03h, want %0d/%03h",
           k,
           vote.found,
           vote.tag,
           want.found,
           want.tag
           ));
    end

    // link report
    if (rpt_valid) begin
      while (report_slot < NumSlots && !slot_valid[report_slot]) report_slot++;
      if (report_slot >= NumSlots) begin
        fail($sformatf("unexpected report in cycle %0d", k));
      end else begin
        int s;
        s = report_slot;
        if (rpt_event !== EvtW'(s)) fail($sformatf("report event %0d, want %0d", rpt_event, s));
        if (k > t0_of(s) + ReportDeadline || k < t0_of(s) + WinUnpack + SlotCycles) begin
          fail($sformatf("report of event %0d in cycle %0d, t0 %0d", s, k, t0_of(s)));
        end
        for (int l = 0; l < NL; l++) begin
          if (rpt_err[l] !== exp_err[s][l]) begin
            fail($sformatf(
                 "event %0d link %0d (%s): causes %03b, want %03b",
                 s,
                 l,
                 st_note[s][l],
                 rpt_err[l],
                 exp_err[s][l]
                 ));
          end
        end
        report_slot++;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_valid[s] && k == t0_of(s) + ReportDeadline + 1 && report_slot <= s) begin
        fail($sformatf("no report of event %0d by cycle %0d", s, t0_of(s) + ReportDeadline));
      end
    end

    // replay
    replay_slot = -1;
    rc = 0;
    for (int s = 0; s < NumSlots; s++) begin
      int c;
      c = k - (t0_of(s) + WinRoute + ReplayLatency);
      if (slot_valid[s] && c >= 0 && c < SlotCycles) begin
        replay_slot = s;
        rc = c;
      end
    end
    if (replay_slot < 0) begin
      if (replay_valid !== '0)
        fail($sformatf("replay valid %h in idle cycle %0d", replay_valid, k));
    end else begin
      int s;
      s = replay_slot;
      if (replay_cycle !== CycleW'(rc)) begin
        fail($sformatf("replay cycle %0d, want %0d", replay_cycle, rc));
      end
      for (int l = 0; l < NL; l++) begin
        bit want_valid;
        want_valid = exp_pass[s][l] && st_sv[s][l][rc];
        if (replay_valid[l] !== want_valid) begin
          fail($sformatf(
               "event %0d link %0d (%s) cycle %0d: replay valid %0d, want %0d",
               s,
               l,
               st_note[s][l],
               rc,
               replay_valid[l],
               want_valid
               ));
        end else if (want_valid && replay_stub[l] !== st_stub[s][l][rc]) begin
          fail($sformatf(
               "event %0d link %0d cycle %0d: replay stub %h, want %h",
               s,
               l,
               rc,
               replay_stub[l],
               st_stub[s][l][rc]
               ));
        end
      end
    end
  endtask

  // crc anchors: CRC-32/MPEG-2 of "123456789" is 0x0376E6E7
  task automatic check_crc_anchors();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    crc = crc_word(crc, 64'h3132_3334_3536_3738, 64);
    crc = crc_word(crc, 64'h39, 8);
    if (crc != 32'h0376_E6E7) fail($sformatf("testbench crc check value %h", crc));
    if (gct_crc_pkg::crc_next32(gct_crc_pkg::CrcInit, 32'h3132_3334) != 32'hA695_C4AA) begin
      fail("crc_next32 anchor");
    end
    if (gct_crc_pkg::crc_next64(32'hA695_C4AA, 64'h3536_3738_3941_4243) != 32'h01A6_C937) begin
      fail("crc_next64 anchor");
    end
  endtask

  initial begin
    int passed;
    int failed;
    int stubs;

    check_crc_anchors();
    for (int s = 0; s < NumSlots; s++) begin
      plan_slot(s);
      model_slot(s);
    end
    passed = 0;
    failed = 0;
    stubs  = 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (!slot_valid[s]) continue;
      for (int l = 0; l < NL; l++) begin
        if (exp_pass[s][l]) begin
          passed++;
          for (int c = 0; c < SlotCycles; c++) stubs += int'(st_sv[s][l][c]);
        end else if (exp_err[s][l] != '0) begin
          failed++;
        end
      end
    end
    if ($test$plusargs("verbose")) begin
      for (int s = 0; s < NumSlots; s++) begin
        $display("slot %0d valid %0d tag %03h threshold %0d", s, slot_valid[s], slot_tag[s],
                 st_threshold[s]);
        for (int l = 0; l < NL; l++) begin
          if (exp_err[s][l] != '0 || st_note[s][l] != "good") begin
            $display("  link %0d %s: causes %03b pass %0d", l, st_note[s][l], exp_err[s][l],
                     exp_pass[s][l]);
          end
        end
      end
    end
    if (slot_valid[4] || slot_valid[7] || slot_valid[12] || slot_valid[13] || !slot_valid[6]) begin
      fail("slot plan does not give the intended empty slots");
    end

    run(4);
    while (report_slot < NumSlots && !slot_valid[report_slot]) report_slot++;
    if (report_slot != NumSlots) fail("missing link reports");
    if (errors != 0) $fatal(1, "FAIL %0d mismatches", errors);
    $display("PASS unpack: %0d links passed, %0d failed, %0d stubs replayed", passed, failed,
             stubs);
    $finish;
  end

  // watchdog
  initial begin
    repeat (LastCycle + 1000) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
