module ctrl_model
  import gct_pkg::*;
  import ctrl_check_pkg::*;
#(
    parameter int unsigned NumTypes = NumSeedTypes
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic        [ApbAddrW-1:0] paddr_i,
    input  logic        [ApbDataW-1:0] pwdata_i,
    input  logic        [ApbDataW-1:0] prdata_i,
    input  logic                       pready_i,
    input  logic                       pslverr_i,
    input  logic                       irq_i,
    input  win_t                       win_i      [NumSteps],
    input  const_bank_t                cfg_i      [       2],
    output vote_t                      vote_o,
    output logic                       lnk_valid_o,
    output logic        [    EvtW-1:0] lnk_event_o,
    output link_err_t                  lnk_err_o  [NumLinks]
);

  localparam int unsigned ReportDeadline = 84;
  localparam int unsigned FirstReport = WinUnpack + 1;
  localparam int unsigned SwapDelay = 3;
  localparam int unsigned CheckDelay = 2;

  localparam int unsigned WinStart[NumSteps] = '{
      WinUnpack,
      WinRoute,
      WinSeed,
      WinMatch,
      WinAdmit,
      WinFit,
      WinDup,
      WinFormat,
      WinRelease,
      WinEmit
  };

  typedef struct {
    logic [EvtW-1:0]     number;
    logic [TagW-1:0]     tag;
    logic                bank;
    logic [NumLinks-1:0] link_err;
  } event_t;

  typedef struct {
    logic [EvtW-1:0] number;
    link_err_t       err[NumLinks];
  } report_t;

  typedef struct {
    longint start;
    logic   bank;
  } carried_t;

  longint                 cycle = 0;

  // sequencer state
  longint                 t0;
  bit                     aligned = 0;
  bit                     run = 0;
  longint                 run_set = 0;
  bit                     slot_waiting = 0;
  longint                 slot_start;
  logic        [EvtW-1:0] slot_number;
  logic                   slot_bank;
  longint                 last_emit = -1;
  longint                 last_report = -1;
  int unsigned            empty_run = 0;
  int unsigned            loss = 4;
  logic        [    31:0] align_cfg = AlignCfgReset;
  logic        [     3:0] irq_status = '0;
  logic        [     3:0] irq_enable = '0;
  int unsigned            events_started = 0;

  // constants state
  const_bank_t            bank                      [       2];
  logic                   active = 1'b0;
  bit                     pending = 0;
  longint                 request;
  int unsigned            request_code;
  int unsigned            check_result = 0;
  carried_t               carried                   [       $];

  // statistics for the testbench
  int unsigned            strobes_seen = 0;
  int unsigned            alignments = 0;
  int unsigned            losses = 0;
  int unsigned            empty_slots = 0;
  int unsigned            swaps_done = 0;
  int unsigned            swaps_refused = 0;
  int unsigned            table_writes = 0;
  int unsigned            table_refusals = 0;
  int unsigned            register_reads = 0;

  event_t                 expected                  [NumSteps] [longint];
  report_t                reports                   [longint];
  vote_t                  votes                     [longint];

  // stimulus knobs
  int unsigned            force_empty = 0;
  int unsigned            slot_found_percent = 90;
  int unsigned            search_vote_period = 300;

  initial begin
    build_table_map();
    bank[0] = gct_const_pkg::DefaultConsts;
    bank[1] = gct_const_pkg::DefaultConsts;
  end

  function automatic void fail(input string what);
    $display("FAIL %s (cycle %0d)", what, cycle);
    $fatal(1);
  endfunction

  function automatic bit in_use(input logic b);
    if (b == active) return 1;
    if (pending) return 1;
    foreach (carried[i]) begin
      if (carried[i].bank == b && carried[i].start <= cycle
          && cycle <= carried[i].start + WinRelease) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // last cycle in which an event carries bank b
  function automatic longint last_release(input logic b);
    longint last;
    last = -1;
    foreach (carried[i]) begin
      if (carried[i].bank == b) last = carried[i].start + WinRelease;
    end
    return last;
  endfunction

  function automatic logic [31:0] status();
    return 32'(check_result) << StCheckLsb | 32'(!in_use(!active)) << StWritable |
        32'(pending) << StPending | 32'(active) << StActive | 32'(aligned && run) << StAligned;
  endfunction

  function automatic void start_event(longint start, logic [EvtW-1:0] number, logic [TagW-1:0] tag,
                                      logic event_bank);
    event_t  e;
    report_t r;
    longint  when;
    e.number = number;
    e.tag = tag;
    e.bank = event_bank;
    e.link_err = '0;
    r.number = number;
    for (int l = 0; l < NumLinks; l++) begin
      r.err[l] = ($urandom_range(0, 9) == 0) ? link_err_t'($urandom_range(1, 7)) : '0;
      e.link_err[l] = |r.err[l];
    end
    when = start + FirstReport + $urandom_range(0, ReportDeadline - FirstReport);
    if ($urandom_range(0, 3) == 0) when = start + ReportDeadline;
    if (when <= last_report) when = last_report + 1;
    if (when > start + ReportDeadline) fail("link report schedule");

    // an event without a report keeps a clear mask
    if ($urandom_range(0, 15) == 0) begin
      e.link_err = '0;
    end else begin
      reports[when] = r;
      last_report   = when;
    end
    for (int s = 0; s < NumSteps; s++) begin
      event_t shown;
      shown = e;
      if (s == STEP_UNPACK) shown.link_err = '0;
      expected[s][start+WinStart[s]] = shown;
    end
    carried.push_back('{start: start, bank: event_bank});
    while (carried.size() > 0 && carried[0].start + WinRelease < start) void'(carried.pop_front());
    last_emit = start + WinEmit;
    events_started++;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NumSteps; s++) expected[s].delete();
    reports.delete();
    carried.delete();
    aligned = 0;
    run = 0;
    run_set = 0;
    slot_waiting = 0;
    last_emit = -1;
    last_report = -1;
    empty_run = 0;
    loss = 4;
    align_cfg = AlignCfgReset;
    irq_status = '0;
    irq_enable = '0;
    events_started = 0;
    bank[0] = gct_const_pkg::DefaultConsts;
    bank[1] = gct_const_pkg::DefaultConsts;
    active = 1'b0;
    pending = 0;
    check_result = 0;
  endfunction

  // register reads against the model
  function automatic void check_read(input logic [15:0] addr, input logic [31:0] data,
                                     input logic err);
    logic [31:0] want;
    bit known;
    known = 1;
    case (addr)
      AddrCtrl: want = 32'(run);
      AddrSwap: want = 32'(pending);
      AddrStatus: want = status();
      AddrAlignCfg: want = align_cfg;
      AddrIrqStatus: want = 32'(irq_status);
      AddrIrqEnable: want = 32'(irq_enable);
      AddrEventCount: want = events_started;
      default: known = 0;
    endcase
    if (known) begin
      register_reads++;
      if (err || data !== want) begin
        fail($sformatf("read %04h returned %08h, model %08h", addr, data, want));
      end
    end
  endfunction

  function automatic void table_access(input logic write, input logic [15:0] addr,
                                       input logic [31:0] wdata, input logic [31:0] rdata,
                                       input logic err);
    logic b;
    int unsigned offset;
    bit mapped;
    b = addr[13];
    offset = 32'(addr[12:0]);
    mapped = table_map.exists(offset);
    if (!write) begin
      if (!mapped && (!err || rdata !== '0)) fail($sformatf("read of table hole %04h", addr));
      if (mapped && (err || rdata !== bank_read(bank[b], table_map[offset]))) begin
        fail($sformatf("table read %04h returned %08h", addr, rdata));
      end
      return;
    end
    table_writes++;
    if (err !== (!mapped || in_use(b))) begin
      fail($sformatf("table write %04h: pslverr %0d, bank %0d in use %0d", addr, err, b, in_use(b)
           ));
    end
    if (err) table_refusals++;
    else bank_write(bank[b], table_map[offset], wdata);
  endfunction

  // one cycle of the model, cycle is the one that just ended
  function automatic void model_cycle();
    vote_t seen;
    logic run_next;
    logic [3:0] irq_set;
    logic [3:0] irq_clear;
    bit running;
    bit slot_now;
    seen = votes.exists(cycle - VoteLatency) ? votes[cycle-VoteLatency] : '0;
    run_next = run;
    irq_set = '0;
    irq_clear = '0;
    running = aligned && run;
    slot_now = running && cycle > t0 && (cycle - t0) % SlotCycles == 0;

    // transfer completing in this cycle
    if (psel_i && penable_i && pready_i) begin
      if (paddr_i[15:14] == 2'b01) begin
        table_access(pwrite_i, paddr_i, pwdata_i, prdata_i, pslverr_i);
      end else if (!pwrite_i) begin
        check_read(paddr_i, prdata_i, pslverr_i);
      end else if (!pslverr_i) begin
        case (paddr_i)
          AddrCtrl: run_next = pwdata_i[0];
          AddrAlignCfg: begin
            loss = pwdata_i[11:8];
            align_cfg = pwdata_i & 32'h0000_0F1F;
          end
          AddrIrqEnable: irq_enable = pwdata_i[3:0];
          AddrIrqStatus: irq_clear = pwdata_i[3:0];
          AddrSwap: begin
            if (pwdata_i[0] && !pending) begin
              pending = 1;
              request = cycle;
              request_code = check_code(bank[!active], NumTypes);
            end
          end
          default: ;
        endcase
      end
    end

    // swap verdict and exchange
    if (pending && cycle == request + CheckDelay && request_code != 0) begin
      pending = 0;
      check_result = request_code;
      irq_set[IrqSwapRefused] = 1'b1;
      swaps_refused++;
    end else if (pending && cycle >= request + SwapDelay && (!running || slot_now)) begin
      pending = 0;
      active = !active;
      check_result = 0;
      irq_set[IrqSwapDone] = 1'b1;
      swaps_done++;
    end

    // vote of a started slot, or a search
    if (slot_waiting && cycle == slot_start + VoteLatency) begin
      slot_waiting = 0;
      if (seen.found) begin
        start_event(slot_start, slot_number, seen.tag, slot_bank);
        empty_run = 0;
      end else begin
        empty_run++;
        empty_slots++;
        if (empty_run >= loss) begin
          irq_set[IrqAlignLost] = 1'b1;
          losses++;
        end
      end
    end else if (run && !aligned && !slot_waiting && last_emit < cycle && seen.found
                 && cycle - VoteLatency > run_set) begin
      t0 = cycle - VoteLatency;
      aligned = 1;
      empty_run = 0;
      alignments++;
      start_event(t0, '0, seen.tag, active);
    end

    if (slot_now) begin
      slot_waiting = 1;
      slot_start = cycle;
      slot_number = EvtW'((cycle - t0) / SlotCycles);
      slot_bank = active;
    end

    if (!run_next) aligned = 0;
    if (run_next && !run) run_set = cycle;
    run = run_next;
    irq_status = (irq_status & ~irq_clear) | irq_set;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model_reset();
    end else begin
      for (int s = 0; s < NumSteps; s++) begin
        if (expected[s].exists(cycle)) begin
          event_t e;
          e = expected[s][cycle];
          if (!win_i[s].start) fail($sformatf("no strobe of step %0d for event %0d", s, e.number));
          if (win_i[s].desc.valid !== 1'b1 || win_i[s].desc.number !== e.number
              || win_i[s].desc.tag !== e.tag || win_i[s].desc.bank !== e.bank
              || win_i[s].desc.spy !== 1'b0 || win_i[s].desc.link_err !== e.link_err) begin
            fail($sformatf(
                 "descriptor of step %0d for event %0d: bank %0d, model %0d",
                 s,
                 e.number,
                 win_i[s].desc.bank,
                 e.bank
                 ));
          end
          expected[s].delete(cycle);
          strobes_seen++;
        end else if (win_i[s].start) begin
          fail($sformatf("unexpected strobe of step %0d, number %0d", s, win_i[s].desc.number));
        end
      end
      if (irq_i !== |(irq_status & irq_enable)) fail("irq_o differs from the model");
      if (cfg_i[0] !== bank[0] || cfg_i[1] !== bank[1]) fail("cfg_o differs from the model");
      model_cycle();
    end
    cycle <= cycle + 1;
  end

  // votes and link reports for the coming cycle
  always @(negedge clk_i) begin
    longint port;
    port = cycle - VoteLatency;
    if (!votes.exists(port)) begin
      vote_t v;
      v.tag = TagW'($urandom);
      if (aligned && port > t0 && (port - t0) % SlotCycles == 0) begin
        if (force_empty > 0) begin
          v.found = 1'b0;
          force_empty--;
        end else begin
          v.found = $urandom_range(0, 99) < slot_found_percent;
        end
      end else if (aligned) begin
        v.found = $urandom_range(0, 199) == 0;
      end else begin
        v.found = $urandom_range(0, search_vote_period - 1) == 0;
      end
      votes[port] = v;
    end
    vote_o = votes[port];
    votes.delete(port - 16);

    lnk_valid_o = 1'b0;
    lnk_event_o = EvtW'($urandom);
    for (int l = 0; l < NumLinks; l++) lnk_err_o[l] = link_err_t'($urandom);
    if (reports.exists(cycle)) begin
      lnk_valid_o = 1'b1;
      lnk_event_o = reports[cycle].number;
      lnk_err_o   = reports[cycle].err;
      reports.delete(cycle);
    end
  end

endmodule
