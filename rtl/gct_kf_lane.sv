`include "gct_assert.svh"

module gct_kf_lane
  import gct_pkg::*;
  import gct_kf_pkg::*;
#(
    // 4 in the prompt build, 5 with d0 in the displaced build
    parameter int unsigned NumPar = gct_kf_pkg::NumPar,
    // the records as structs or as vectors of their width
    parameter type fit_in_t = fit_wr_t,
    parameter type fit_out_t = fitted_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  win_t      win_fit_i,
    input  const_wr_t const_wr_i,
    input  fit_in_t   fit_wr_i,
    input  fit_rd_t   ft_rd_i     [2],
    output fit_out_t  ft_rd_data_o[2]
);

  localparam int unsigned LastPass = FitPasses - 1;
  localparam int unsigned LastPos = RingDepth - 1;
  localparam bit FitD0 = NumPar == NumPar5;
  localparam int unsigned NumCovLane = NumPar * (NumPar + 1) / 2;
  localparam int unsigned InputBits = FitD0 ? $bits(fit5_wr_t) : $bits(fit_wr_t);
  localparam int unsigned FittedBits = FitD0 ? $bits(fitted5_t) : $bits(fitted_t);

  typedef struct packed {
    logic [NumPar-1:0][ParW-1:0]     x;
    logic [NumCovLane-1:0][CovW-1:0] cov;
    kf_chi2_t                        chi2_layer;
  } ctx_t;

  // a thread as read from the fit input buffer
  typedef struct packed {
    kf_ctl_t               ctl;
    logic                  hit;
    kf_meas_t              meas;
    logic [TypeW-1:0]      stype;
    helix_t                par;
    logic signed [D0W-1:0] d0;
  } thread_t;

  typedef struct packed {
    logic             active;
    logic [PassW-1:0] pass;
    logic [1:0]       page;
    logic             bank;
  } tracker_t;

  // the input record without d0, and d0 beside it
  // verilator lint_off UNUSEDSIGNAL
  // the lane stores no bend and no primary bit, and d0 only with five parameters
  fit_wr_t wr;
  logic signed [D0W-1:0] wr_d0;
  // verilator lint_on UNUSEDSIGNAL

  if (FitD0) begin : g_input
    fit5_wr_t wide;

    assign wide = fit_wr_i;
    assign wr = '{en: wide.en, page: wide.page, slot: wide.slot, cand: cand_of(wide.cand)};
    assign wr_d0 = wide.cand.par.d0;
  end else begin : g_input
    assign wr = fit_wr_i;
    assign wr_d0 = '0;
  end

  // fit input buffer
  kf_cand_t cand_wdata;
  kf_meta_t meta_wdata;
  logic [BufAddrW-1:0] in_waddr;

  always_comb begin
    in_waddr = {wr.page, wr.slot};
    cand_wdata.valid = wr.cand.valid;
    cand_wdata.stype = wr.cand.cid.stype;
    cand_wdata.par.rinv = wr.cand.par.rinv;
    cand_wdata.par.phi0 = wr.cand.par.phi0;
    cand_wdata.par.tanl = wr.cand.par.tanl;
    cand_wdata.par.z0 = wr.cand.par.z0;
    cand_wdata.hit = wr.cand.hit;
    meta_wdata.valid = wr.cand.valid;
    meta_wdata.cid = wr.cand.cid;
    meta_wdata.hit = wr.cand.hit;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      cand_wdata.meas[l].phi = wr.cand.stub[l].phi;
      cand_wdata.meas[l].z   = wr.cand.stub[l].z;
      cand_wdata.meas[l].r   = wr.cand.stub[l].r;
      meta_wdata.origin[l]   = wr.cand.stub[l].origin;
    end
  end

  logic cand_re;
  logic [BufAddrW-1:0] cand_raddr;
  kf_cand_t cand_rdata;

  gct_ram_1r1w #(
      .Width($bits(kf_cand_t)),
      .Depth(BufDepth)
  ) u_cand_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr.en),
      .waddr_i(in_waddr),
      .wdata_i(cand_wdata),
      .re_i   (cand_re),
      .raddr_i(cand_raddr),
      .rdata_o(cand_rdata)
  );

  logic meta_re;
  logic [BufAddrW-1:0] meta_raddr;
  kf_meta_t meta_rdata;

  gct_ram_1r1w #(
      .Width($bits(kf_meta_t)),
      .Depth(BufDepth)
  ) u_meta_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr.en),
      .waddr_i(in_waddr),
      .wdata_i(meta_wdata),
      .re_i   (meta_re),
      .raddr_i(meta_raddr),
      .rdata_o(meta_rdata)
  );

  // one tracker per event parity, and the ring position shared by both
  tracker_t tracker_d[2], tracker_q[2];
  logic [RingPosW-1:0] pos_d, pos_q;
  logic start;
  logic start_parity;
  logic wrap;

  always_comb begin
    start = win_fit_i.start && win_fit_i.desc.valid;
    start_parity = win_fit_i.desc.number[0];
    wrap = (pos_q == RingPosW'(LastPos));
    tracker_d = tracker_q;
    for (int unsigned q = 0; q < 2; q++) begin
      if (wrap && tracker_q[q].active) begin
        if (tracker_q[q].pass == PassW'(LastPass)) begin
          tracker_d[q].active = 1'b0;
        end else begin
          tracker_d[q].pass = tracker_q[q].pass + 1'b1;
        end
      end
    end
    pos_d = wrap ? '0 : pos_q + 1'b1;
    if (start) begin
      tracker_d[start_parity] = '{
          active: 1'b1,
          pass: '0,
          page: win_fit_i.desc.number[1:0],
          bank: win_fit_i.desc.bank
      };
      pos_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_q[0] <= '0;
      tracker_q[1] <= '0;
      pos_q <= '0;
    end else begin
      tracker_q <= tracker_d;
      pos_q <= pos_d;
    end
  end

  // thread at the current ring position
  tracker_t owner;
  kf_ctl_t entry_d, entry_q;

  always_comb begin
    owner = tracker_q[pos_q[0]];
    entry_d = '{
        valid: owner.active,
        live: 1'b0,
        pass: owner.pass,
        page: owner.page,
        slot: ThreadW'(pos_q >> 1),
        bank: owner.bank
    };
    cand_re = owner.active;
    cand_raddr = {entry_d.page, entry_d.slot};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // thread as read, and as it enters the update once the front stages have passed
  thread_t read_thread;
  thread_t entry_thread;
  // verilator lint_off UNUSEDSIGNAL
  // the thread one stage before its entry feeds the five-parameter update only
  thread_t pre_thread;
  logic [SlopeW-1:0] slope_pre;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [D0W-1:0] d0_rdata;

  always_comb begin
    read_thread.ctl = entry_q;
    read_thread.ctl.live = entry_q.valid && cand_rdata.valid;
    read_thread.hit = read_thread.ctl.live && cand_rdata.hit[entry_q.pass];
    read_thread.meas = cand_rdata.meas[entry_q.pass];
    read_thread.stype = cand_rdata.stype;
    read_thread.par = cand_rdata.par;
    read_thread.d0 = d0_rdata;
  end

  if (FitD0) begin : g_front
    // d0 beside the candidate, and 1/r and the slope in d0 ahead of the update
    gct_ram_1r1w #(
        .Width(D0W),
        .Depth(BufDepth)
    ) u_d0_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr.en),
        .waddr_i(in_waddr),
        .wdata_i(wr_d0),
        .re_i   (cand_re),
        .raddr_i(cand_raddr),
        .rdata_o(d0_rdata)
    );

    gct_kf_slope u_slope (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_i),
        .valid_i   (read_thread.ctl.valid),
        .bank_i    (read_thread.ctl.bank),
        .r_i       (read_thread.meas.r),
        .g_o       (slope_pre)
    );

    thread_t pre_q;
    kf_ctl_t pre_ctl_q[FrontStages-1];

    // thread control is reset, the data beside it is not
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned k = 0; k < FrontStages - 1; k++) begin
          pre_ctl_q[k] <= '0;
        end
      end else begin
        pre_ctl_q[0] <= read_thread.ctl;
        for (int unsigned k = 1; k < FrontStages - 1; k++) begin
          pre_ctl_q[k] <= pre_ctl_q[k-1];
        end
      end
    end

    gct_kf_delay #(
        .Width($bits(thread_t)),
        .Depth(FrontStages - 1)
    ) u_front_delay (
        .clk_i (clk_i),
        .data_i(read_thread),
        .data_o(pre_q)
    );

    kf_ctl_t entry_ctl_q;
    thread_t entry_data_q;

    always_comb begin
      pre_thread = pre_q;
      pre_thread.ctl = pre_ctl_q[FrontStages-2];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_ctl_q <= '0;
      end else begin
        entry_ctl_q <= pre_thread.ctl;
      end
    end

    always_ff @(posedge clk_i) begin
      entry_data_q <= pre_thread;
    end

    always_comb begin
      entry_thread = entry_data_q;
      entry_thread.ctl = entry_ctl_q;
    end
  end else begin : g_front
    assign d0_rdata = '0;
    assign slope_pre = '0;
    assign pre_thread = read_thread;
    assign entry_thread = read_thread;
  end

  // start and measurement tables of both banks
  localparam int unsigned LayerIdxW = $clog2(NumLayers);
  localparam int unsigned TypeIdxW = $clog2(NumSeedTypesMax);
  localparam int unsigned CovIdxW = FitD0 ? $clog2(NumCovInit + 1) : $clog2(NumCovInit);

  logic [NumSeedTypesMax-1:0][NumCovInit-1:0][CovW-1:0] cov_init_table;
  logic [NumSeedTypesMax-1:0][CovW-1:0] cov_init_d0_table;
  logic [NumLayers-1:0][CovW-1:0] var_phi_table;
  logic [NumLayers-1:0][CovW-1:0] var_z_table;

  gct_table_copy #(
      .Table  (TBL_COV_INIT),
      .Rows   (NumSeedTypesMax),
      .Cols   (NumCovInit),
      .Width  (CovW),
      .RowBits(TypeIdxW),
      .ColBits(CovIdxW),
      .Default(gct_const_pkg::DefaultConsts.cov_init)
  ) u_cov_init (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (entry_thread.ctl.bank),
      .banks_o   (),
      .table_o   (cov_init_table)
  );

  if (FitD0) begin : g_cov_init_d0
    gct_table_copy #(
        .Table   (TBL_COV_INIT),
        .Rows    (NumSeedTypesMax),
        .Cols    (1),
        .Width   (CovW),
        .RowBits (TypeIdxW),
        .ColBits (CovIdxW),
        .FirstCol(ParD0),
        .Default (DefaultCovInitD0)
    ) u_cov_init_d0 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_i),
        .bank_i    (entry_thread.ctl.bank),
        .banks_o   (),
        .table_o   (cov_init_d0_table)
    );
  end else begin : g_cov_init_d0
    assign cov_init_d0_table = '0;
  end

  gct_table_copy #(
      .Table  (TBL_VAR_PHI),
      .Rows   (NumLayers),
      .Width  (CovW),
      .RowBits(LayerIdxW),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.var_phi)
  ) u_var_phi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (entry_thread.ctl.bank),
      .banks_o   (),
      .table_o   (var_phi_table)
  );

  gct_table_copy #(
      .Table  (TBL_VAR_Z),
      .Rows   (NumLayers),
      .Width  (CovW),
      .RowBits(LayerIdxW),
      .ColBits(0),
      .Default(gct_const_pkg::DefaultConsts.var_z)
  ) u_var_z (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .const_wr_i(const_wr_i),
      .bank_i    (entry_thread.ctl.bank),
      .banks_o   (),
      .table_o   (var_z_table)
  );

  // new threads start from the seed, returning ones from the ring
  kf_ctl_t ctl_d, ctl_q;
  ctx_t ctx_d, ctx_q;
  logic hit_d, hit_q;
  // verilator lint_off UNUSEDSIGNAL
  // the five-parameter update takes the measurement one stage before its entry
  logic [RadiusW-1:0] r_q;
  logic signed [ResW-1:0] m1_q, m2_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [CovW-1:0] var_phi_q, var_z_q;
  kf_ctl_t ring_ctl;
  ctx_t ring_ctx;
  logic [Chi2W-1:0] ring_chi2;
  // verilator lint_off UNUSEDSIGNAL
  // only the address of the thread one stage before the ring end is needed
  kf_ctl_t ring_pre_ctl;
  // verilator lint_on UNUSEDSIGNAL
  kf_meas_t meas;
  logic [NumPar-1:0][CovW-1:0] cov_init;
  logic type_known;

  always_comb begin
    ctl_d = entry_thread.ctl;
    hit_d = entry_thread.hit;
    meas = entry_thread.meas;
    type_known = entry_thread.stype < TypeW'(NumSeedTypesMax);
    for (int unsigned k = 0; k < NumPar; k++) begin
      if (!type_known) begin
        cov_init[k] = '0;
      end else if (k < NumCovInit) begin
        cov_init[k] = cov_init_table[entry_thread.stype][k];
      end else begin
        cov_init[k] = cov_init_d0_table[entry_thread.stype];
      end
    end
    if (entry_thread.ctl.pass == '0) begin
      ctx_d = '0;
      ctx_d.x[ParRinv] = entry_thread.par.rinv;
      ctx_d.x[ParPhi0] = entry_thread.par.phi0;
      ctx_d.x[ParTanl] = entry_thread.par.tanl;
      ctx_d.x[ParZ0] = entry_thread.par.z0;
      if (FitD0) ctx_d.x[NumPar-1] = entry_thread.d0;
      for (int unsigned k = 0; k < NumPar; k++) begin
        ctx_d.cov[cov_index_of(k, k, NumPar)] = cov_init[k][CovW-1] ? CovW'(CovMax) : cov_init[k];
      end
    end else begin
      ctx_d = ring_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q <= ctx_d;
    hit_q <= hit_d;
    r_q <= meas.r;
    m1_q <= {meas.phi, 2'b00};
    m2_q <= {meas.z, 3'b000};
    var_phi_q <= var_phi_table[entry_thread.ctl.pass];
    var_z_q <= var_z_table[entry_thread.ctl.pass];
  end

  if (FitD0) begin : g_update
    kf5_par_t x_pre;

    always_comb begin
      x_pre[ParRinv] = pre_thread.par.rinv;
      x_pre[ParPhi0] = pre_thread.par.phi0;
      x_pre[ParTanl] = pre_thread.par.tanl;
      x_pre[ParZ0]   = pre_thread.par.z0;
      x_pre[ParD0]   = pre_thread.d0;
    end

    gct_kf_update5 u_update (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_i),
        .ctl_pre_i (pre_thread.ctl),
        .x_pre_i   (x_pre),
        .r_pre_i   (pre_thread.meas.r),
        .g_pre_i   (slope_pre),
        .m1_pre_i  ({pre_thread.meas.phi, 2'b00}),
        .m2_pre_i  ({pre_thread.meas.z, 3'b000}),
        .ctl_i     (ctl_q),
        .ctx_i     (ctx_q),
        .hit_i     (hit_q),
        .var_phi_i (var_phi_q),
        .var_z_i   (var_z_q),
        .ctl_pre_o (ring_pre_ctl),
        .ctl_o     (ring_ctl),
        .ctx_o     (ring_ctx),
        .chi2_o    (ring_chi2)
    );
  end else begin : g_update
    gct_kf_update u_update (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .const_wr_i(const_wr_i),
        .ctl_i     (ctl_q),
        .ctx_i     (ctx_q),
        .hit_i     (hit_q),
        .r_i       (r_q),
        .m1_i      (m1_q),
        .m2_i      (m2_q),
        .var_phi_i (var_phi_q),
        .var_z_i   (var_z_q),
        .ctl_pre_o (ring_pre_ctl),
        .ctl_o     (ring_ctl),
        .ctx_o     (ring_ctx),
        .chi2_o    (ring_chi2)
    );
  end

  // fitted track at the end of the sixth pass
  logic ft_we;
  logic [BufAddrW-1:0] ft_waddr;
  fit_out_t ft_wdata;

  always_comb begin
    meta_re = ring_pre_ctl.valid && (ring_pre_ctl.pass == PassW'(LastPass));
    meta_raddr = {ring_pre_ctl.page, ring_pre_ctl.slot};
    ft_we = ring_ctl.valid && (ring_ctl.pass == PassW'(LastPass));
    ft_waddr = {ring_ctl.page, ring_ctl.slot};
  end

  if (FitD0) begin : g_fitted
    fitted5_t fitted;

    always_comb begin
      fitted = '0;
      if (meta_rdata.valid) begin
        fitted.valid = 1'b1;
        fitted.cid = meta_rdata.cid;
        fitted.par.rinv = ring_ctx.x[ParRinv];
        fitted.par.phi0 = ring_ctx.x[ParPhi0];
        fitted.par.tanl = ring_ctx.x[ParTanl];
        fitted.par.z0 = ring_ctx.x[ParZ0];
        fitted.par.d0 = ring_ctx.x[NumPar-1];
        fitted.chi2 = ring_chi2;
        fitted.chi2_layer = ring_ctx.chi2_layer;
        fitted.hit = meta_rdata.hit;
        fitted.origin = meta_rdata.origin;
      end
    end

    assign ft_wdata = fitted;
  end else begin : g_fitted
    fitted_t fitted;

    always_comb begin
      fitted = '0;
      if (meta_rdata.valid) begin
        fitted.valid = 1'b1;
        fitted.cid = meta_rdata.cid;
        fitted.par.rinv = ring_ctx.x[ParRinv];
        fitted.par.phi0 = ring_ctx.x[ParPhi0];
        fitted.par.tanl = ring_ctx.x[ParTanl];
        fitted.par.z0 = ring_ctx.x[ParZ0];
        fitted.chi2 = ring_chi2;
        fitted.chi2_layer = ring_ctx.chi2_layer;
        fitted.hit = meta_rdata.hit;
        fitted.origin = meta_rdata.origin;
      end
    end

    assign ft_wdata = fitted;
  end

  // fitted-track buffer, one copy per read port
  fit_rd_t rd_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q[0] <= '0;
      rd_q[1] <= '0;
    end else begin
      rd_q <= ft_rd_i;
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_port
    gct_ram_1r1w #(
        .Width($bits(fit_out_t)),
        .Depth(BufDepth)
    ) u_ft_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ft_we),
        .waddr_i(ft_waddr),
        .wdata_i(ft_wdata),
        .re_i   (rd_q[p].valid),
        .raddr_i({rd_q[p].page, rd_q[p].slot}),
        .rdata_o(ft_rd_data_o[p])
    );

    `GCT_ASSERT(ft_write_page_not_read,
                ft_we && rd_q[p].valid |-> rd_q[p].page != ft_waddr[BufAddrW-1:ThreadW])
    `GCT_ASSERT(read_slot_in_range, ft_rd_i[p].valid |-> 32'(ft_rd_i[p].slot) < ThreadsPerLane)
  end

  // ring occupancy
  `GCT_ASSERT(
      returning_thread_in_ring,
      ctl_d.valid && ctl_d.pass != '0 |-> ring_ctl.valid && ring_ctl.page == ctl_d.page && ring_ctl.slot == ctl_d.slot && ring_ctl.bank == ctl_d.bank && ring_ctl.pass == ctl_d.pass - 1'b1)
  `GCT_ASSERT(
      new_thread_finds_free_position,
      ctl_d.valid && ctl_d.pass == '0 |-> !ring_ctl.valid || ring_ctl.pass == PassW'(LastPass))
  `GCT_ASSERT(fitted_matches_candidate, ft_we |-> ring_ctl.live == meta_rdata.valid)
  `GCT_ASSERT(event_on_own_parity, owner.active |-> owner.page[0] == pos_q[0])
  `GCT_ASSERT(start_on_ring_boundary,
              start && (tracker_q[0].active || tracker_q[1].active) |-> wrap)
  `GCT_ASSERT(
      start_on_free_parity,
      start |-> !tracker_q[start_parity].active || tracker_q[start_parity].pass == PassW'(LastPass))
  `GCT_ASSERT(slot_in_range, owner.active |-> 32'(pos_q >> 1) < ThreadsPerLane)

  // buffer pages
  `GCT_ASSERT(
      input_write_page_not_read,
      wr.en |-> !(tracker_q[0].active && wr.page == tracker_q[0].page) && !(tracker_q[1].active && wr.page == tracker_q[1].page) && !(meta_re && wr.page == ring_pre_ctl.page))
  `GCT_ASSERT(input_slot_in_range, wr.en |-> 32'(wr.slot) < ThreadsPerLane)
  `GCT_ASSERT(seed_type_in_range, ctl_d.live |-> 32'(entry_thread.stype) < NumSeedTypesMax)
  `GCT_ASSERT_INIT(parameters_supported, NumPar == gct_kf_pkg::NumPar || NumPar == NumPar5)
  `GCT_ASSERT_INIT(input_record_fits, $bits(fit_in_t) == InputBits)
  `GCT_ASSERT_INIT(fitted_record_fits, $bits(fit_out_t) == FittedBits)

endmodule
