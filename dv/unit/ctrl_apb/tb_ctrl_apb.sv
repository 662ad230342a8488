module tb_ctrl_apb;

  import gct_pkg::*;
  import ctrl_check_pkg::*;

  localparam int unsigned NumTypes = NumSeedTypes;
  localparam int unsigned NumMems = NumRegions * MemsPerRegion;
  localparam longint unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic         [   ApbAddrW-1:0] paddr;
  logic         [   ApbDataW-1:0] pwdata;
  logic         [   ApbDataW-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  vote_t                          vote;
  link_err_t                      lnk_err          [  NumLinks];
  reg_req_t                       mon_req;
  reg_rsp_t                       mon_rsp;
  logic                           mon_irq;
  logic                           spy_irq;
  logic                           spy_busy;
  logic         [       EvtW-1:0] spy_event;
  spy_cause_t                     spy_select;
  logic         [       TagW-1:0] spy_tag;
  logic         [  SpyEveryW-1:0] spy_every;
  logic                           spy_restart;
  logic         [   NumLinks-1:0] link_enable;
  logic         [      LinkW-1:0] align_threshold;
  win_t                           win              [  NumSteps];
  const_bank_t                    cfg              [         2];
  const_wr_t                      const_wr;

  tb_const_copy u_const_copy (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .const_wr_i(const_wr),
      .banks_o   (cfg)
  );

  // monitor inputs held idle
  logic         [     TruncW-1:0] rtr_trunc        [   NumMems];
  logic         [     TruncW-1:0] pair_trunc       [NumRegions] [NumTypes];
  logic         [     SeedIdxW:0] small_trunc      [NumRegions] [NumTypes];
  logic         [AdmitCountW-1:0] region_count     [NumRegions];
  logic         [            6:0] region_drop      [NumRegions];
  logic         [     GrantW-1:0] type_grants      [  NumTypes];
  trunc_flags_t                   sum_flags;
  logic                           fmt_pulse = 1'b0;
  logic                           ro_tvalid;
  logic         [   ReadoutW-1:0] ro_tdata;
  logic                           ro_tlast;

  always_comb begin
    vote = '0;
    for (int l = 0; l < NumLinks; l++) lnk_err[l] = '0;
    for (int m = 0; m < NumMems; m++) rtr_trunc[m] = '0;
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < NumTypes; s++) begin
        pair_trunc[r][s]  = '0;
        small_trunc[r][s] = '0;
      end
      region_count[r] = '0;
      region_drop[r]  = '0;
    end
    for (int s = 0; s < NumTypes; s++) type_grants[s] = '0;
  end

  gct_ctrl #(
      .NumTypes(NumTypes),
      .Build   (BUILD_PROMPT)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (4'($urandom)),
      .pprot_i          (3'($urandom)),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .vote_i           (vote),
      .lnk_rpt_valid_i  (1'b0),
      .lnk_rpt_event_i  ('0),
      .lnk_err_i        (lnk_err),
      .mon_irq_i        (mon_irq),
      .mon_req_o        (mon_req),
      .mon_rsp_i        (mon_rsp),
      .spy_irq_i        (spy_irq),
      .spy_busy_i       (spy_busy),
      .spy_event_i      (spy_event),
      .spy_select_o     (spy_select),
      .spy_tag_o        (spy_tag),
      .spy_every_o      (spy_every),
      .spy_restart_o    (spy_restart),
      .link_enable_o    (link_enable),
      .align_threshold_o(align_threshold),
      .win_o            (win),
      .const_wr_o       (const_wr)
  );

  gct_monitor #(
      .NumLinks  (NumLinks),
      .NumRegions(NumRegions),
      .NumTypes  (NumTypes)
  ) u_monitor (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .win_unpack_i      (win[STEP_UNPACK]),
      .win_route_i       (win[STEP_ROUTE]),
      .win_format_i      (win[STEP_FORMAT]),
      .reg_req_i         (mon_req),
      .reg_rsp_o         (mon_rsp),
      .irq_o             (mon_irq),
      .spy_irq_o         (spy_irq),
      .link_stub_i       ('0),
      .link_stub_valid_i ('0),
      .link_frame_i      ('0),
      .link_frame_valid_i('0),
      .link_frame_kind_i ('0),
      .link_enable_i     (link_enable),
      .spy_select_i      (spy_select),
      .spy_tag_i         (spy_tag),
      .spy_every_i       (spy_every),
      .spy_restart_i     (spy_restart),
      .spy_busy_o        (spy_busy),
      .spy_event_o       (spy_event),
      .ob_we_i           (1'b0),
      .ob_waddr_i        ('0),
      .ob_wdata_i        ('0),
      .ob_wpage_i        ('0),
      .lnk_rpt_valid_i   (1'b0),
      .lnk_rpt_event_i   ('0),
      .lnk_err_i         (lnk_err),
      .rtr_rpt_valid_i   (1'b0),
      .rtr_rpt_event_i   ('0),
      .rtr_port_trunc_i  (rtr_trunc),
      .rtr_budget_trunc_i(rtr_trunc),
      .rtr_unrouted_i    ('0),
      .seed_rpt_valid_i  (1'b0),
      .seed_rpt_event_i  ('0),
      .seed_pair_trunc_i (pair_trunc),
      .seed_sbuf_trunc_i (pair_trunc),
      .match_rpt_valid_i (1'b0),
      .match_rpt_event_i ('0),
      .match_trunc_i     (small_trunc),
      .match_grants_i    (type_grants),
      .adm_rpt_valid_i   (1'b0),
      .adm_rpt_event_i   ('0),
      .adm_guest_i       (region_count),
      .adm_merge_i       (region_count),
      .adm_fit_trunc_i   (small_trunc),
      .dup_rpt_valid_i   (1'b0),
      .dup_rpt_event_i   ('0),
      .dup_removed_i     (region_drop),
      .fmt_rpt_valid_i   (fmt_pulse),
      .fmt_rpt_event_i   ('0),
      .fmt_region_drop_i (region_drop),
      .fmt_overflow_i    ('0),
      .fmt_count_i       ('0),
      .fmt_page_drop_i   (1'b0),
      .sum_event_i       ('0),
      .sum_flags_o       (sum_flags),
      .ro_tvalid_o       (ro_tvalid),
      .ro_tready_i       (1'b0),
      .ro_tdata_o        (ro_tdata),
      .ro_tlast_o        (ro_tlast)
  );

  ctrl_apb_master u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  const_bank_t model[2];
  int unsigned checks = 0;

  task automatic fail(input string what);
    $display("FAIL %s (cycle %0d)", what, u_apb.cycle);
    $fatal(1);
  endtask

  // watchdog and reset behaviour
  int unsigned restarts = 0;

  always @(posedge clk) begin
    if (u_apb.cycle > WatchdogCycles) fail("watchdog");
    if (u_apb.cycle > 0 && !rst_n && (pready || irq || ro_tvalid)) fail("output active in reset");
    if (rst_n && spy_restart) restarts++;
    if (rst_n && (spy_busy || spy_irq)) fail("spy capture active without events");
  end

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input logic expected_err);
    logic [31:0] rdata;
    logic err;
    u_apb.transfer(1'b0, addr, '0, rdata, err);
    checks++;
    if (err !== expected_err || rdata !== expected) begin
      fail($sformatf(
           "read %04h: data %08h err %0d, expected %08h err %0d",
           addr,
           rdata,
           err,
           expected,
           expected_err
           ));
    end
  endtask

  task automatic write_check(input logic [15:0] addr, input logic [31:0] data,
                             input logic expected_err);
    logic [31:0] rdata;
    logic err;
    u_apb.transfer(1'b1, addr, data, rdata, err);
    checks++;
    if (err !== expected_err) begin
      fail($sformatf("write %04h: err %0d, expected %0d", addr, err, expected_err));
    end
  endtask

  task automatic check_cfg(input string when);
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      if (cfg[b] !== model[b]) begin
        foreach (table_map[offset]) begin
          if (bank_read(cfg[b], table_map[offset]) !== bank_read(model[b], table_map[offset])) begin
            $display("bank %0d offset %04h: cfg_o %08h, model %08h", b, offset, bank_read(
                     cfg[b], table_map[offset]), bank_read(model[b], table_map[offset]));
          end
        end
        fail($sformatf("cfg_o[%0d] differs from the model %s", b, when));
      end
    end
  endtask

  task automatic read_bank(input int b);
    foreach (table_map[offset]) begin
      read_check(TableBase + BankStride * 16'(b) + 16'(offset), bank_read(
                 model[b], table_map[offset]), 1'b0);
    end
  endtask

  task automatic write_bank_random(input int b, input logic expected_err);
    foreach (table_map[offset]) begin
      logic [31:0] value;
      value = $urandom;
      write_check(TableBase + BankStride * 16'(b) + 16'(offset), value, expected_err);
      if (!expected_err) bank_write(model[b], table_map[offset], value);
    end
  endtask

  // writes the entries that the constants check reads
  task automatic write_check_fields(input int b, input const_bank_t source);
    for (int r = 0; r < NumRegions; r++) begin
      for (int s = 0; s < int'(NumTypes); s++) begin
        write_check(TableBase + BankStride * 16'(b) + 16'('hE00 + 64 * r + 4 * s),
                    32'(source.fit_quota[r][s]), 1'b0);
      end
      write_check(TableBase + BankStride * 16'(b) + 16'('h1200 + 4 * r), 32'(source.region_cap[r]),
                  1'b0);
    end
    for (int s = 0; s < int'(NumTypes); s++) begin
      write_check(TableBase + BankStride * 16'(b) + 16'('h40 + 4 * s), 32'(source.weight[s]), 1'b0);
    end
    model[b] = source;
  endtask

  function automatic logic [31:0] status_value(input logic active, input logic pending,
                                               input logic writable, input int unsigned code);
    return 32'(code) << StCheckLsb | 32'(writable) << StWritable | 32'(pending) << StPending
         | 32'(active) << StActive;
  endfunction

  // swap while not running, with an interrupt clear in the cycle the swap takes effect
  task automatic swap_with_clear(input logic new_active);
    logic [31:0] rdata;
    logic err;
    longint unsigned request;
    u_apb.transfer(1'b1, AddrSwap, 32'h1, rdata, err);
    request = u_apb.done_cycle;
    if (err) fail("swap request refused on the bus");
    u_apb.wait_for_done_at(request + 3);
    u_apb.transfer(1'b1, AddrIrqStatus, 32'(1 << IrqSwapDone), rdata, err);
    if (u_apb.done_cycle != request + 3) fail("interrupt clear missed the swap cycle");
    read_check(AddrStatus, status_value(new_active, 1'b0, 1'b1, 0), 1'b0);
  endtask


  initial begin
    logic [31:0] rdata;
    logic err;
    logic [31:0] link_en_expected;
    longint unsigned release_cycle;
    const_bank_t candidate;
    logic active;
    int unsigned edge_weights[8][8];
    int unsigned edge_codes[8];

    build_table_map();
    active   = 1'b0;
    model[0] = gct_const_pkg::DefaultConsts;
    model[1] = gct_const_pkg::DefaultConsts;

    // an access that starts in reset completes in the first cycle after reset
    repeat (3) @(posedge clk);
    fork
      u_apb.transfer(1'b0, AddrId, '0, rdata, err);
      begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = u_apb.cycle + 1;
      end
    join
    if (u_apb.done_cycle != release_cycle || rdata !== IdValue || err) begin
      fail($sformatf(
           "access waiting in reset: done %0d, reset ends %0d, data %08h",
           u_apb.done_cycle,
           release_cycle,
           rdata
           ));
    end

    // table and counter accesses waiting in reset
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    fork
      u_apb.transfer(1'b0, TableBase + 16'h0018, '0, rdata, err);
      begin
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = u_apb.cycle + 1;
      end
    join
    if (u_apb.done_cycle != release_cycle || rdata !== 32'(model[0].edge_band) || err) begin
      fail($sformatf(
           "table access waiting in reset: done %0d, reset ends %0d, data %08h",
           u_apb.done_cycle,
           release_cycle,
           rdata
           ));
    end

    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    fork
      u_apb.transfer(1'b0, 16'h0400, '0, rdata, err);
      begin
        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        release_cycle = u_apb.cycle + 1;
      end
    join
    if (u_apb.done_cycle != release_cycle + 2 || rdata !== '0 || err) begin
      fail($sformatf(
           "counter access waiting in reset: done %0d, reset ends %0d",
           u_apb.done_cycle,
           release_cycle
           ));
    end

    // setup phase in the first cycle after reset
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = u_apb.cycle + 1;
    u_apb.transfer(1'b0, AddrBuild, '0, rdata, err);
    if (u_apb.done_cycle != release_cycle + 1 || u_apb.waits != 0 || rdata !== BuildValue) begin
      fail("access starting in the first cycle after reset");
    end
    $display("reset accesses done");

    // reset values
    read_check(AddrId, IdValue, 1'b0);
    read_check(AddrBuild, BuildValue, 1'b0);
    read_check(AddrCtrl, '0, 1'b0);
    read_check(AddrSwap, '0, 1'b0);
    read_check(AddrStatus, status_value(1'b0, 1'b0, 1'b1, 0), 1'b0);
    read_check(AddrLinkEn, LinkEnReset, 1'b0);
    read_check(AddrAlignCfg, AlignCfgReset, 1'b0);
    read_check(AddrIrqStatus, '0, 1'b0);
    read_check(AddrIrqEnable, '0, 1'b0);
    read_check(AddrEventCount, '0, 1'b0);
    read_check(AddrSpyCtrl, '0, 1'b0);
    read_check(AddrSpyTag, '0, 1'b0);
    read_check(AddrSpyEvery, '0, 1'b0);
    read_check(AddrSpyStatus, '0, 1'b0);
    if (spy_select !== '0 || spy_tag !== '0 || spy_every !== '0) fail("spy register outputs after reset");
    if (link_enable !== '1 || align_threshold !== 5'd13) fail("link enable or threshold outputs");
    check_cfg("after reset");

    // read-write registers
    for (int k = 0; k < 20; k++) begin
      logic [31:0] value;
      value = $urandom;
      write_check(AddrLinkEn, value, 1'b0);
      link_en_expected = value & LinkEnReset;
      read_check(AddrLinkEn, link_en_expected, 1'b0);
      if (link_enable !== value[NumLinks-1:0]) fail("link_enable_o");
      value = $urandom;
      write_check(AddrAlignCfg, value, 1'b0);
      read_check(AddrAlignCfg, value & 32'h0000_0F1F, 1'b0);
      if (align_threshold !== value[4:0]) fail("align_threshold_o");
      value = $urandom;
      write_check(AddrIrqEnable, value, 1'b0);
      read_check(AddrIrqEnable, value & IrqMask, 1'b0);
      value = $urandom;
      write_check(AddrSpyCtrl, value, 1'b0);
      read_check(AddrSpyCtrl, value & 32'hF, 1'b0);
      if (spy_select !== value[3:0]) fail("spy_select_o");
      value = $urandom;
      write_check(AddrSpyTag, value, 1'b0);
      read_check(AddrSpyTag, value & 32'hFFF, 1'b0);
      if (spy_tag !== value[TagW-1:0]) fail("spy_tag_o");
      value = $urandom;
      restarts = 0;
      write_check(AddrSpyEvery, value, 1'b0);
      read_check(AddrSpyEvery, value & 32'hFFFF, 1'b0);
      if (spy_every !== value[SpyEveryW-1:0]) fail("spy_every_o");
      if (restarts != 1) fail($sformatf("%0d count restarts for one write to SPY_EVERY", restarts));
      read_check(AddrSpyStatus, '0, 1'b0);
      value = $urandom;
      write_check(AddrCtrl, value & 32'hFFFF_FFFE, 1'b0);
      read_check(AddrCtrl, '0, 1'b0);
    end
    write_check(AddrCtrl, 32'h1, 1'b0);
    read_check(AddrCtrl, 32'h1, 1'b0);
    write_check(AddrCtrl, 32'h0, 1'b0);
    write_check(AddrIrqEnable, 32'h0, 1'b0);
    write_check(AddrSwap, 32'h0, 1'b0);
    restarts = 0;
    write_check(AddrSpyCtrl, 32'h0, 1'b0);
    write_check(AddrSpyTag, 32'h0, 1'b0);
    read_check(AddrSpyEvery, spy_every, 1'b0);
    if (restarts != 0) fail("count restart without a write to SPY_EVERY");
    read_check(AddrSwap, 32'h0, 1'b0);

    // read-only registers refuse writes and keep their values
    write_check(AddrId, 32'h0, 1'b1);
    write_check(AddrBuild, 32'h0, 1'b1);
    write_check(AddrStatus, 32'hFFFF_FFFF, 1'b1);
    write_check(AddrEventCount, 32'h1234, 1'b1);
    write_check(AddrSpyStatus, 32'hFFFF_FFFF, 1'b1);
    read_check(AddrSpyStatus, '0, 1'b0);
    read_check(AddrId, IdValue, 1'b0);
    read_check(AddrBuild, BuildValue, 1'b0);
    read_check(AddrStatus, status_value(1'b0, 1'b0, 1'b1, 0), 1'b0);
    read_check(AddrEventCount, '0, 1'b0);

    // unmapped addresses
    for (int a = 'h28; a < 'h100; a += 4) begin
      if (a >= int'(AddrSpyCtrl) && a <= int'(AddrSpyStatus)) continue;
      read_check(16'(a), '0, 1'b1);
      write_check(16'(a), $urandom, 1'b1);
    end
    read_check(16'h0002, '0, 1'b1);
    read_check(16'h1000, '0, 1'b1);
    read_check(16'h3FFC, '0, 1'b1);
    read_check(16'h8000, '0, 1'b1);
    read_check(16'hC000, '0, 1'b1);
    read_check(16'hFFFC, '0, 1'b1);
    write_check(16'h8000, 32'h1, 1'b1);
    write_check(16'hFFFC, 32'h1, 1'b1);
    read_check(AddrLinkEn, link_en_expected, 1'b0);

    // counters go through the monitor with two wait states
    read_check(16'h0100, '0, 1'b0);
    if (u_apb.waits != 2) fail($sformatf("counter read took %0d wait states", u_apb.waits));
    read_check(16'h0E90, '0, 1'b0);
    write_check(16'h0400, 32'h1, 1'b1);
    write_check(AddrCounterClear, 32'h1, 1'b0);
    if (u_apb.waits != 2) fail("counter clear wait states");
    read_check(AddrCounterClear, '0, 1'b0);
    read_check(16'h010C, '0, 1'b1);
    read_check(16'h0280, '0, 1'b1);
    read_check(16'(16'h0600 + 4 * NumTypes), '0, 1'b1);
    for (int a = 'h0E94; a <= 'h0E9C; a += 4) begin
      read_check(16'(a), '0, 1'b0);
      if (u_apb.waits != 2) fail($sformatf("spy counter read took %0d wait states", u_apb.waits));
      write_check(16'(a), 32'h1, 1'b1);
    end
    read_check(16'h0EA0, '0, 1'b1);
    read_check(16'h0F04, '0, 1'b1);
    read_check(16'h0F40, '0, 1'b0);
    read_check(16'(16'h0F40 + 4 * (NumTypes - 1)), '0, 1'b0);
    read_check(16'(16'h0F40 + 4 * NumTypes), '0, 1'b1);
    write_check(16'h0F40, 32'h1, 1'b1);
    read_check(16'h0FFC, '0, 1'b1);
    read_check(16'h0101, '0, 1'b1);
    $display("registers done, %0d accesses", checks);

    // table holes in both banks, reads return 0 and writes have no effect
    for (int b = 0; b < 2; b++) begin
      for (int unsigned offset = 0; offset < 'h2000; offset += 4) begin
        if (!table_map.exists(offset)) begin
          read_check(TableBase + BankStride * 16'(b) + 16'(offset), '0, 1'b1);
          write_check(TableBase + BankStride * 16'(b) + 16'(offset), $urandom, 1'b1);
        end
      end
      read_check(TableBase + BankStride * 16'(b) + 16'h0002, '0, 1'b1);
    end
    check_cfg("after hole writes");

    // default contents of both banks
    read_bank(0);
    read_bank(1);
    $display("defaults read back, %0d accesses", checks);

    // the active bank refuses writes, the shadow bank takes them
    write_bank_random(0, 1'b1);
    write_bank_random(1, 1'b0);
    check_cfg("after shadow writes");
    read_bank(0);
    read_bank(1);

    // refused swaps, one for each check code
    for (int code = 1; code <= 3; code++) begin
      candidate = model[1];
      make_passing(candidate, NumTypes);
      case (code)
        1: begin
          candidate.fit_quota[5][0] = 4'd7;
          candidate.fit_quota[5][1] = 4'd6;
          candidate.region_cap[0]   = 7'd60;
        end
        2: begin
          candidate.weight[0] = 4'd8;
          candidate.weight[1] = 4'd7;
          candidate.region_cap[0] = 7'd60;
        end
        default: begin
          for (int r = 0; r < NumRegions; r++) candidate.region_cap[r] = 7'd8;
          candidate.region_cap[7] = 7'd9;
        end
      endcase
      if (check_code(candidate, NumTypes) != code) fail("test constants do not fail as intended");
      write_check_fields(1, candidate);
      write_check(AddrSwap, 32'h1, 1'b0);
      repeat (5) @(posedge clk);
      read_check(AddrStatus, status_value(1'b0, 1'b0, 1'b1, code), 1'b0);
      read_check(AddrSwap, '0, 1'b0);
      read_check(AddrIrqStatus, 32'(1 << IrqSwapRefused), 1'b0);
      write_check(AddrIrqStatus, 32'(1 << IrqSwapRefused), 1'b0);
      read_check(AddrIrqStatus, '0, 1'b0);
      check_cfg("after a refused swap");
    end

    // the weight check at its edges, on whichever bank is the shadow
    if (NumTypes != 8) fail("the weight sets are written for 8 seed types");
    edge_weights = '{
        '{2, 2, 2, 2, 2, 2, 2, 2},
        '{3, 1, 1, 1, 1, 1, 1, 1},
        '{4, 4, 1, 1, 1, 1, 1, 1},
        '{4, 2, 1, 1, 1, 1, 1, 1},
        '{4, 2, 2, 2, 1, 1, 1, 1},
        '{3, 3, 2, 1, 1, 1, 1, 1},
        '{4, 3, 1, 1, 1, 1, 1, 1},
        '{2, 2, 2, 2, 2, 2, 1, 1}
    };
    edge_codes = '{2, 4, 0, 4, 0, 0, 4, 0};
    for (int k = 0; k < 8; k++) begin
      logic shadow;
      shadow = !active;
      candidate = model[shadow];
      make_passing(candidate, NumTypes);
      for (int s = 0; s < 8; s++) candidate.weight[s] = 4'(edge_weights[k][s]);
      if (check_code(candidate, NumTypes) != edge_codes[k]) begin
        fail($sformatf("weight set %0d does not give code %0d", k, edge_codes[k]));
      end
      write_check_fields(shadow, candidate);
      write_check(AddrSwap, 32'h1, 1'b0);
      repeat (5) @(posedge clk);
      if (edge_codes[k] == 0) begin
        active = shadow;
        read_check(AddrStatus, status_value(active, 1'b0, 1'b1, 0), 1'b0);
        read_check(AddrIrqStatus, 32'(1 << IrqSwapDone), 1'b0);
      end else begin
        read_check(AddrStatus, status_value(active, 1'b0, 1'b1, edge_codes[k]), 1'b0);
        read_check(AddrIrqStatus, 32'(1 << IrqSwapRefused), 1'b0);
      end
      write_check(AddrIrqStatus, 32'hF, 1'b0);
      check_cfg($sformatf("after weight set %0d", k));
    end
    if (active) fail("bank 0 not active after the weight sets");
    $display("weight sets done");

    // a zero weight of a built type is refused
    candidate = model[1];
    make_passing(candidate, NumTypes);
    candidate.weight[1] = 4'd0;
    write_check_fields(1, candidate);
    write_check(AddrSwap, 32'h1, 1'b0);
    repeat (5) @(posedge clk);
    read_check(AddrStatus, status_value(1'b0, 1'b0, 1'b1, 2), 1'b0);
    write_check(AddrIrqStatus, 32'hF, 1'b0);

    // weights and quotas of types that are not built are not checked
    candidate = model[1];
    make_passing(candidate, NumTypes);
    write_check_fields(1, candidate);
    write_check(TableBase + BankStride + 16'h0040 + 16'(4 * NumTypes), 32'h0, 1'b0);
    write_check(TableBase + BankStride + 16'h0040 + 16'(4 * (NumSeedTypesMax - 1)), 32'hF, 1'b0);
    write_check(TableBase + BankStride + 16'h0E00 + 16'(64 * 2 + 4 * (NumSeedTypesMax - 1)), 32'hF,
                1'b0);
    model[1].weight[NumTypes] = 4'd0;
    model[1].weight[NumSeedTypesMax-1] = 4'd15;
    model[1].fit_quota[2][NumSeedTypesMax-1] = 4'd15;

    // accepted swap, the interrupt clear in the swap cycle leaves the bit set
    write_check(AddrIrqEnable, 32'(1 << IrqSwapDone), 1'b0);
    swap_with_clear(1'b1);
    read_check(AddrIrqStatus, 32'(1 << IrqSwapDone), 1'b0);
    if (!irq) fail("irq_o low with an enabled status bit");
    write_check(AddrIrqStatus, 32'(1 << IrqSwapDone), 1'b0);
    read_check(AddrIrqStatus, '0, 1'b0);
    if (irq) fail("irq_o high after clear");
    write_check(AddrIrqEnable, 32'h0, 1'b0);
    check_cfg("after the swap");

    // bank 0 is now the shadow
    write_bank_random(1, 1'b1);
    write_bank_random(0, 1'b0);
    check_cfg("after shadow writes to bank 0");
    read_bank(0);
    read_bank(1);

    // a write to the shadow bank while a swap is pending fails
    candidate = model[0];
    make_passing(candidate, NumTypes);
    write_check_fields(0, candidate);
    u_apb.transfer(1'b1, AddrSwap, 32'h1, rdata, err);
    read_check(AddrStatus, status_value(1'b1, 1'b1, 1'b0, 0), 1'b0);
    write_check(TableBase + 16'h0018, 32'h5, 1'b1);
    repeat (4) @(posedge clk);
    read_check(AddrStatus, status_value(1'b0, 1'b0, 1'b1, 0), 1'b0);
    write_check(TableBase + 16'h0018, 32'h5, 1'b1);
    write_check(TableBase + BankStride + 16'h0018, 32'h5, 1'b0);
    model[1].edge_band = 13'd5;
    check_cfg("after the second swap");

    // a swap request while one is pending is ignored
    u_apb.transfer(1'b1, AddrSwap, 32'h1, rdata, err);
    write_check(AddrSwap, 32'h1, 1'b0);
    repeat (10) @(posedge clk);
    read_check(AddrStatus, status_value(1'b1, 1'b0, 1'b1, 0), 1'b0);
    check_cfg("after the ignored request");

    // a dropped readout record sets IRQ_STATUS bit 3 and is counted
    write_check(AddrIrqStatus, 32'hF, 1'b0);
    write_check(AddrIrqEnable, 32'(1 << IrqReadoutDrop), 1'b0);
    for (int k = 0; k <= ReadoutFifoWords / ReadoutRecordWords; k++) begin
      @(negedge clk);
      fmt_pulse = 1'b1;
      @(negedge clk);
      fmt_pulse = 1'b0;
      repeat (8) @(posedge clk);
      if (k < ReadoutFifoWords / ReadoutRecordWords && irq) fail("readout interrupt too early");
    end
    if (!irq) fail("readout interrupt missing");
    read_check(AddrIrqStatus, 32'(1 << IrqReadoutDrop), 1'b0);
    read_check(16'h0E90, ReadoutFifoWords / ReadoutRecordWords, 1'b0);
    read_check(16'h0E88, 32'h1, 1'b0);
    write_check(AddrIrqStatus, 32'(1 << IrqReadoutDrop), 1'b0);
    read_check(AddrIrqStatus, '0, 1'b0);
    write_check(AddrCounterClear, 32'h1, 1'b0);
    read_check(16'h0E90, '0, 1'b0);
    read_check(16'h0E88, '0, 1'b0);

    $display("PASS tb_ctrl_apb, %0d accesses", checks);
    $finish;
  end

endmodule
