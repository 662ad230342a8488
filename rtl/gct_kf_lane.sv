`include "gct_assert.svh"

module gct_kf_lane
  import gct_pkg::*;
  import gct_kf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  win_t        win_fit_i,
    input  const_wr_t   const_wr_i,
    input  fit_wr_t     fit_wr_i,
    input  fit_rd_t     ft_rd_i     [2],
    output fitted_t     ft_rd_data_o[2]
);

  localparam int unsigned LastPass = FitPasses - 1;
  localparam int unsigned LastPos = RingDepth - 1;

  typedef struct packed {
    logic             active;
    logic [PassW-1:0] pass;
    logic [1:0]       page;
    logic             bank;
  } tracker_t;

  // fit input buffer
  kf_cand_t cand_wdata;
  kf_meta_t meta_wdata;
  logic [BufAddrW-1:0] in_waddr;

  always_comb begin
    in_waddr = {fit_wr_i.page, fit_wr_i.slot};
    cand_wdata.valid = fit_wr_i.cand.valid;
    cand_wdata.stype = fit_wr_i.cand.cid.stype;
    cand_wdata.par = fit_wr_i.cand.par;
    cand_wdata.hit = fit_wr_i.cand.hit;
    meta_wdata.valid = fit_wr_i.cand.valid;
    meta_wdata.cid = fit_wr_i.cand.cid;
    meta_wdata.hit = fit_wr_i.cand.hit;
    for (int unsigned l = 0; l < NumLayers; l++) begin
      cand_wdata.meas[l].phi = fit_wr_i.cand.stub[l].phi;
      cand_wdata.meas[l].z   = fit_wr_i.cand.stub[l].z;
      cand_wdata.meas[l].r   = fit_wr_i.cand.stub[l].r;
      meta_wdata.origin[l]   = fit_wr_i.cand.stub[l].origin;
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
      .we_i   (fit_wr_i.en),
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
      .we_i   (fit_wr_i.en),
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

  // start and measurement tables of both banks
  localparam int unsigned LayerIdxW = $clog2(NumLayers);
  localparam int unsigned TypeIdxW = $clog2(NumSeedTypesMax);
  localparam int unsigned CovIdxW = $clog2(NumCovInit);

  logic [NumSeedTypesMax-1:0][NumCovInit-1:0][CovW-1:0] cov_init_table;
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
      .bank_i    (entry_q.bank),
      .banks_o   (),
      .table_o   (cov_init_table)
  );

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
      .bank_i    (entry_q.bank),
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
      .bank_i    (entry_q.bank),
      .banks_o   (),
      .table_o   (var_z_table)
  );

  // new threads start from the seed, returning ones from the ring
  kf_ctl_t ctl_d, ctl_q;
  kf_ctx_t ctx_d, ctx_q;
  logic hit_d, hit_q;
  logic [RadiusW-1:0] r_q;
  logic signed [ResW-1:0] m1_q, m2_q;
  logic [CovW-1:0] var_phi_q, var_z_q;
  kf_ctl_t ring_ctl;
  kf_ctx_t ring_ctx;
  logic [Chi2W-1:0] ring_chi2;
  // verilator lint_off UNUSEDSIGNAL
  // only the address of the thread one stage before the ring end is needed
  kf_ctl_t ring_pre_ctl;
  // verilator lint_on UNUSEDSIGNAL
  kf_meas_t meas;
  logic [NumPar-1:0][CovW-1:0] cov_init;

  always_comb begin
    ctl_d = entry_q;
    ctl_d.live = entry_q.valid && cand_rdata.valid;
    hit_d = ctl_d.live && cand_rdata.hit[entry_q.pass];
    meas = cand_rdata.meas[entry_q.pass];
    cov_init = (cand_rdata.stype < TypeW'(NumSeedTypesMax))
             ? cov_init_table[cand_rdata.stype] : '0;
    if (entry_q.pass == '0) begin
      ctx_d = '0;
      ctx_d.x[ParRinv] = cand_rdata.par.rinv;
      ctx_d.x[ParPhi0] = cand_rdata.par.phi0;
      ctx_d.x[ParTanl] = cand_rdata.par.tanl;
      ctx_d.x[ParZ0] = cand_rdata.par.z0;
      for (int unsigned k = 0; k < NumPar; k++) begin
        ctx_d.cov[cov_index(k, k)] = cov_init[k][CovW-1] ? CovW'(CovMax) : cov_init[k];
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
    var_phi_q <= var_phi_table[entry_q.pass];
    var_z_q <= var_z_table[entry_q.pass];
  end

  gct_kf_update u_update (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .const_wr_i(const_wr_i),
      .ctl_i    (ctl_q),
      .ctx_i    (ctx_q),
      .hit_i    (hit_q),
      .r_i      (r_q),
      .m1_i     (m1_q),
      .m2_i     (m2_q),
      .var_phi_i(var_phi_q),
      .var_z_i  (var_z_q),
      .ctl_pre_o(ring_pre_ctl),
      .ctl_o    (ring_ctl),
      .ctx_o    (ring_ctx),
      .chi2_o   (ring_chi2)
  );

  // fitted track at the end of the sixth pass
  logic ft_we;
  logic [BufAddrW-1:0] ft_waddr;
  fitted_t ft_wdata;

  always_comb begin
    meta_re = ring_pre_ctl.valid && (ring_pre_ctl.pass == PassW'(LastPass));
    meta_raddr = {ring_pre_ctl.page, ring_pre_ctl.slot};
    ft_we = ring_ctl.valid && (ring_ctl.pass == PassW'(LastPass));
    ft_waddr = {ring_ctl.page, ring_ctl.slot};
    ft_wdata = '0;
    if (meta_rdata.valid) begin
      ft_wdata.valid = 1'b1;
      ft_wdata.cid = meta_rdata.cid;
      ft_wdata.par.rinv = ring_ctx.x[ParRinv];
      ft_wdata.par.phi0 = ring_ctx.x[ParPhi0];
      ft_wdata.par.tanl = ring_ctx.x[ParTanl];
      ft_wdata.par.z0 = ring_ctx.x[ParZ0];
      ft_wdata.chi2 = ring_chi2;
      ft_wdata.chi2_layer = ring_ctx.chi2_layer;
      ft_wdata.hit = meta_rdata.hit;
      ft_wdata.origin = meta_rdata.origin;
    end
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
        .Width($bits(fitted_t)),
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
      entry_q.valid && entry_q.pass != '0 |-> ring_ctl.valid && ring_ctl.page == entry_q.page && ring_ctl.slot == entry_q.slot && ring_ctl.bank == entry_q.bank && ring_ctl.pass == entry_q.pass - 1'b1)
  `GCT_ASSERT(
      new_thread_finds_free_position,
      entry_q.valid && entry_q.pass == '0 |-> !ring_ctl.valid || ring_ctl.pass == PassW'(LastPass))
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
      fit_wr_i.en |-> !(tracker_q[0].active && fit_wr_i.page == tracker_q[0].page) && !(tracker_q[1].active && fit_wr_i.page == tracker_q[1].page) && !(meta_re && fit_wr_i.page == ring_pre_ctl.page))
  `GCT_ASSERT(input_slot_in_range, fit_wr_i.en |-> 32'(fit_wr_i.slot) < ThreadsPerLane)
  `GCT_ASSERT(seed_type_in_range, ctl_d.live |-> 32'(cand_rdata.stype) < NumSeedTypesMax)

endmodule
