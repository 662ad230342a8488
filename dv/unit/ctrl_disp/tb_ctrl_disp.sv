module tb_ctrl_disp;

  import gct_pkg::*;

  localparam int unsigned NumTypes = NumSeedTypesDisplaced;
  localparam logic [ApbAddrW-1:0] AddrBuild = 16'h0004;
  localparam logic [ApbAddrW-1:0] TableBase = 16'h4000;
  localparam logic [ApbAddrW-1:0] BankStride = 16'h2000;
  localparam longint unsigned WatchdogCycles = 200_000;

  // values of the specification's table of displaced defaults
  localparam int unsigned SpecD0Proj[NumLayers] = '{185751, 120346, 85446, 62828, 49678, 39558};
  localparam int unsigned SpecTripDphi[NumTripletTypes] = '{748, 849, 1111};
  localparam int unsigned SpecTripDz[NumTripletTypes] = '{6432, 10034, 6990};
  localparam int unsigned SpecD0Gain[NumTripletTypes] = '{7088, 11274, 5717};
  localparam int unsigned SpecRinvCorr[NumTripletTypes] = '{16084, 9351, 12717};
  localparam int unsigned SpecPhi0Corr[NumTripletTypes] = '{9267, 7032, 8445};
  localparam int unsigned SpecZ0Max[NumTripletTypes] = '{14549, 24010, 12110};
  localparam int unsigned SpecMatchQuota[NumTypes] = '{8, 8, 12, 12, 0, 0, 0, 0, 8, 4, 4};
  localparam int unsigned SpecFitQuota[NumTypes] = '{1, 1, 3, 3, 0, 0, 0, 0, 2, 1, 1};
  localparam int unsigned SpecWinPhi[NumTripletTypes][NumLayers] = '{
      '{334, 130, 77, 147, 270, 555},
      '{606, 272, 147, 147, 270, 510},
      '{220, 101, 77, 153, 270, 510}
  };
  localparam int unsigned SpecWinZ[NumTripletTypes][NumLayers] = '{
      '{2930, 1730, 453, 4042, 6432, 9819},
      '{10330, 8011, 5434, 4042, 4676, 10034},
      '{1613, 1023, 453, 3235, 4676, 6990}
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;
  link_err_t           lnk_err  [NumLinks];
  reg_req_t            mon_req;
  win_t                win      [NumSteps];
  const_wr_t           const_wr;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) lnk_err[l] = '0;
  end

  gct_ctrl #(
      .NumTypes(NumTypes),
      .Build   (BUILD_DISPLACED)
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
      .irq_o            (),
      .vote_i           ('0),
      .lnk_rpt_valid_i  (1'b0),
      .lnk_rpt_event_i  ('0),
      .lnk_err_i        (lnk_err),
      .mon_irq_i        (1'b0),
      .mon_req_o        (mon_req),
      .mon_rsp_i        ('{ready: mon_req.valid, rdata: '0, err: 1'b0}),
      .link_enable_o    (),
      .align_threshold_o(),
      .win_o            (win),
      .const_wr_o       (const_wr)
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

  // table writes seen on the bus, out of reset, because the bus register takes its
  // reset value only at the first clock edge of a reset that starts at time 0
  const_wr_t bus_log[$];

  always @(posedge clk) begin
    if (rst_n && const_wr.en) bus_log.push_back(const_wr);
  end

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endfunction

  task automatic read_check(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                            input logic expected_err, input string what);
    logic [31:0] rdata;
    logic err;
    u_apb.transfer(1'b0, addr, '0, rdata, err);
    checks++;
    if (err !== expected_err || (!expected_err && rdata !== expected)) begin
      fail($sformatf("read %s at %04h: %08h err %0b, expected %08h err %0b", what, addr, rdata,
                     err, expected, expected_err));
    end
  endtask

  // one table entry of the displaced build
  typedef struct {
    int unsigned offset;
    table_e      table_id;
    int unsigned outer;
    int unsigned inner;
    int unsigned width;
    int unsigned value;
    string       name;
  } entry_t;

  entry_t entries[$];

  function automatic void add(int unsigned offset, table_e table_id, int unsigned outer,
                              int unsigned inner, int unsigned width, int unsigned value,
                              string name);
    entries.push_back('{offset, table_id, outer, inner, width, value, name});
  endfunction

  function automatic void build_entries();
    for (int t = 0; t < NumTripletTypes; t++) begin
      int unsigned s;
      s = FirstTripletType + t;
      add('h80 + 32 * s + 20, TBL_CUTS, s, 5, 16, SpecTripDphi[t], $sformatf("trip_dphi[%0d]", s));
      add('h80 + 32 * s + 24, TBL_CUTS, s, 6, 16, SpecTripDz[t], $sformatf("trip_dz[%0d]", s));
      add('h80 + 32 * s + 28, TBL_CUTS, s, 7, 17, 2560, $sformatf("d0_max[%0d]", s));
      add('h80 + 32 * s + 16, TBL_CUTS, s, 4, 17, SpecZ0Max[t], $sformatf("z0_max[%0d]", s));
      add('h1880 + 32 * s + 0, TBL_TRIP_GAIN, s, 0, 16, SpecD0Gain[t],
          $sformatf("d0_gain[%0d]", s));
      add('h1880 + 32 * s + 4, TBL_TRIP_GAIN, s, 1, 16, SpecRinvCorr[t],
          $sformatf("rinv_corr[%0d]", s));
      add('h1880 + 32 * s + 8, TBL_TRIP_GAIN, s, 2, 16, SpecPhi0Corr[t],
          $sformatf("phi0_corr[%0d]", s));
      for (int l = 0; l < NumLayers; l++) begin
        add('h800 + 32 * s + 4 * l, TBL_WIN_PHI, s, l, 16, SpecWinPhi[t][l],
            $sformatf("win_phi[%0d][%0d]", s, l));
        add('hA00 + 32 * s + 4 * l, TBL_WIN_Z, s, l, 16, SpecWinZ[t][l],
            $sformatf("win_z[%0d][%0d]", s, l));
      end
    end
    for (int s = 0; s < NumTypes; s++) begin
      add('h1040 + 32 * s + 16, TBL_COV_INIT, s, 4, 24, (s < FirstTripletType) ? 65536 : 261051,
          $sformatf("cov_init[%0d][4]", s));
      add('h40 + 4 * s, TBL_WEIGHT, s, 0, 4, 1, $sformatf("weight[%0d]", s));
      for (int r = 0; r < NumRegions; r++) begin
        add('hC00 + 64 * r + 4 * s, TBL_MATCH_QUOTA, r, s, 5, SpecMatchQuota[s],
            $sformatf("match_quota[%0d][%0d]", r, s));
        add('hE00 + 64 * r + 4 * s, TBL_FIT_QUOTA, r, s, 4, SpecFitQuota[s],
            $sformatf("fit_quota[%0d][%0d]", r, s));
      end
    end
    for (int l = 0; l < NumLayers; l++) begin
      add('h1800 + 4 * l, TBL_D0_PROJ, l, 0, 18, SpecD0Proj[l], $sformatf("d0_proj[%0d]", l));
    end
  endfunction

  // addresses left unmapped in the displaced build
  int unsigned holes[$];

  function automatic void build_holes();
    for (int s = 0; s < FirstTripletType; s++) begin
      for (int f = 5; f < 8; f++) holes.push_back('h80 + 32 * s + 4 * f);
      for (int f = 0; f < 8; f++) holes.push_back('h1880 + 32 * s + 4 * f);
    end
    for (int s = FirstTripletType; s < NumTypes; s++) begin
      for (int f = 3; f < 8; f++) holes.push_back('h1880 + 32 * s + 4 * f);
    end
    for (int s = 0; s < NumTypes; s++) begin
      for (int k = 5; k < 8; k++) holes.push_back('h1040 + 32 * s + 4 * k);
    end
    for (int l = NumLayers; l < 32; l++) holes.push_back('h1800 + 4 * l);
    holes.push_back('h1880 + 32 * NumTypes);
    holes.push_back('h80 + 32 * NumTypes + 20);
  endfunction

  initial begin
    logic [31:0] rdata;
    logic err;
    build_entries();
    build_holes();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    read_check(AddrBuild, BuildRegDisplaced, 1'b0, "BUILD");
    read_check(AddrBuild, 32'h0030_0B01, 1'b0, "BUILD");

    // defaults in both banks
    for (int b = 0; b < 2; b++) begin
      foreach (entries[i]) begin
        read_check(TableBase + BankStride * b + 16'(entries[i].offset), entries[i].value, 1'b0,
                   $sformatf("default %s bank %0d", entries[i].name, b));
      end
      foreach (holes[i]) begin
        read_check(TableBase + BankStride * b + 16'(holes[i]), '0, 1'b1,
                   $sformatf("hole bank %0d", b));
      end
    end

    // writes to the active bank fail
    foreach (entries[i]) begin
      if (i % 7 == 0) begin
        u_apb.transfer(1'b1, TableBase + 16'(entries[i].offset), $urandom, rdata, err);
        checks++;
        if (err !== 1'b1) fail($sformatf("write of %s to the active bank passes", entries[i].name));
      end
    end
    repeat (3) @(posedge clk);
    if (bus_log.size() != 0) fail("a refused write reached the table bus");
    bus_log.delete();

    // writes to the shadow bank reach the bus and read back masked
    foreach (entries[i]) begin
      logic [31:0] value;
      logic [31:0] masked;
      const_wr_t seen;
      value  = $urandom;
      masked = value & 32'((64'(1) << entries[i].width) - 1);
      u_apb.transfer(1'b1, TableBase + BankStride + 16'(entries[i].offset), value, rdata, err);
      checks++;
      if (err !== 1'b0) fail($sformatf("write of %s to the shadow bank fails", entries[i].name));
      repeat (3) @(posedge clk);
      if (bus_log.size() != 1) begin
        fail($sformatf("write of %s gives %0d bus writes", entries[i].name, bus_log.size()));
      end else begin
        seen = bus_log.pop_front();
        checks++;
        if (seen.bank !== 1'b1 || seen.table_id !== entries[i].table_id
            || 32'(seen.outer) !== entries[i].outer || 32'(seen.inner) !== entries[i].inner
            || 32'(seen.data) !== masked) begin
          fail($sformatf("bus write of %s: table %s outer %0d inner %0d data %0d bank %0d",
                         entries[i].name, seen.table_id.name(), seen.outer, seen.inner, seen.data,
                         seen.bank));
        end
      end
      bus_log.delete();
      read_check(TableBase + BankStride + 16'(entries[i].offset), masked, 1'b0,
                 $sformatf("written %s", entries[i].name));
      read_check(TableBase + 16'(entries[i].offset), entries[i].value, 1'b0,
                 $sformatf("active %s after the shadow write", entries[i].name));
    end

    if (errors == 0) begin
      $display("PASS ctrl_disp %0d checks", checks);
    end else begin
      $display("FAIL ctrl_disp %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL ctrl_disp watchdog");
    $fatal(1);
  end

endmodule
