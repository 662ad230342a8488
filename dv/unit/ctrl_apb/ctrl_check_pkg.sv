package ctrl_check_pkg;

  import gct_pkg::*;

  // control and status registers
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrSwap = 16'h000C;
  localparam logic [15:0] AddrStatus = 16'h0010;
  localparam logic [15:0] AddrLinkEn = 16'h0014;
  localparam logic [15:0] AddrAlignCfg = 16'h0018;
  localparam logic [15:0] AddrIrqStatus = 16'h001C;
  localparam logic [15:0] AddrIrqEnable = 16'h0020;
  localparam logic [15:0] AddrEventCount = 16'h0024;
  localparam logic [15:0] AddrSpyCtrl = 16'h0030;
  localparam logic [15:0] AddrSpyTag = 16'h0034;
  localparam logic [15:0] AddrSpyEvery = 16'h0038;
  localparam logic [15:0] AddrSpyStatus = 16'h003C;
  localparam logic [15:0] AddrCounterClear = 16'h0F00;
  localparam logic [15:0] TableBase = 16'h4000;
  localparam logic [15:0] BankStride = 16'h2000;

  localparam logic [31:0] IdValue = 32'h4743_5446;
  localparam logic [31:0] BuildValue = 32'h0020_0800;
  localparam logic [31:0] LinkEnReset = 32'h00FF_FFFF;
  localparam logic [31:0] AlignCfgReset = 32'h0000_040D;

  // status bits
  localparam int unsigned StAligned = 0;
  localparam int unsigned StActive = 1;
  localparam int unsigned StPending = 2;
  localparam int unsigned StWritable = 3;
  localparam int unsigned StCheckLsb = 4;

  // interrupt bits
  localparam int unsigned IrqAlignLost = 0;
  localparam int unsigned IrqSwapDone = 1;
  localparam int unsigned IrqSwapRefused = 2;
  localparam int unsigned IrqReadoutDrop = 3;
  localparam int unsigned IrqSpyDrop = 4;
  localparam logic [31:0] IrqMask = 32'h1F;

  typedef enum int {
    K_RADIUS,
    K_EDGE_BAND,
    K_Z_BAND,
    K_MIN_LAYERS,
    K_Q_CHI2_TIGHT,
    K_Q_CHI2_LOOSE,
    K_Q_HITS,
    K_WEIGHT,
    K_PAIR_DPHI,
    K_PAIR_DZ,
    K_GAP_BASE,
    K_RINV_MAX,
    K_Z0_MAX,
    K_GAP_RECIP,
    K_WIN_PHI,
    K_WIN_Z,
    K_MATCH_QUOTA,
    K_FIT_QUOTA,
    K_VAR_PHI,
    K_VAR_Z,
    K_COV_INIT,
    K_REGION_CAP,
    K_FIT_RECIP
  } kind_e;

  typedef struct {
    kind_e       kind;
    int          i;
    int          j;
    int unsigned width;
  } entry_t;

  // every table entry by offset within a bank, listed from the table layout
  entry_t table_map[int unsigned];

  function automatic void add(int unsigned offset, kind_e kind, int i, int j, int unsigned width);
    table_map[offset] = '{kind: kind, i: i, j: j, width: width};
  endfunction

  function automatic void build_table_map();
    table_map.delete();
    for (int l = 0; l < 6; l++) add(4 * l, K_RADIUS, l, 0, 12);
    add('h18, K_EDGE_BAND, 0, 0, 13);
    add('h1C, K_Z_BAND, 0, 0, 14);
    add('h20, K_MIN_LAYERS, 0, 0, 3);
    add('h24, K_Q_CHI2_TIGHT, 0, 0, 16);
    add('h28, K_Q_CHI2_LOOSE, 0, 0, 16);
    add('h2C, K_Q_HITS, 0, 0, 3);
    for (int s = 0; s < 11; s++) begin
      add('h40 + 4 * s, K_WEIGHT, s, 0, 4);
      add('h80 + 32 * s + 0, K_PAIR_DPHI, s, 0, 16);
      add('h80 + 32 * s + 4, K_PAIR_DZ, s, 0, 16);
      add('h80 + 32 * s + 8, K_GAP_BASE, s, 0, 13);
      add('h80 + 32 * s + 12, K_RINV_MAX, s, 0, 17);
      add('h80 + 32 * s + 16, K_Z0_MAX, s, 0, 17);
      for (int i = 0; i < 32; i++) add('h200 + 128 * s + 4 * i, K_GAP_RECIP, s, i, 18);
      for (int l = 0; l < 6; l++) begin
        add('h800 + 32 * s + 4 * l, K_WIN_PHI, s, l, 16);
        add('hA00 + 32 * s + 4 * l, K_WIN_Z, s, l, 16);
      end
      for (int k = 0; k < 4; k++) add('h1040 + 32 * s + 4 * k, K_COV_INIT, s, k, 24);
    end
    for (int r = 0; r < 8; r++) begin
      for (int s = 0; s < 11; s++) begin
        add('hC00 + 64 * r + 4 * s, K_MATCH_QUOTA, r, s, 5);
        add('hE00 + 64 * r + 4 * s, K_FIT_QUOTA, r, s, 4);
      end
      add('h1200 + 4 * r, K_REGION_CAP, r, 0, 7);
    end
    for (int l = 0; l < 6; l++) begin
      add('h1000 + 4 * l, K_VAR_PHI, l, 0, 24);
      add('h1020 + 4 * l, K_VAR_Z, l, 0, 24);
    end
    for (int i = 0; i < 256; i++) add('h1400 + 4 * i, K_FIT_RECIP, i, 0, 18);
  endfunction

  function automatic logic [31:0] mask_of(int unsigned width);
    return (64'(1) << width) - 1;
  endfunction

  function automatic logic [31:0] bank_read(const_bank_t bank, entry_t e);
    case (e.kind)
      K_RADIUS: return 32'(bank.radius[e.i]);
      K_EDGE_BAND: return 32'(bank.edge_band);
      K_Z_BAND: return 32'(bank.z_band);
      K_MIN_LAYERS: return 32'(bank.min_layers);
      K_Q_CHI2_TIGHT: return 32'(bank.q_chi2_tight);
      K_Q_CHI2_LOOSE: return 32'(bank.q_chi2_loose);
      K_Q_HITS: return 32'(bank.q_hits);
      K_WEIGHT: return 32'(bank.weight[e.i]);
      K_PAIR_DPHI: return 32'(bank.pair_dphi[e.i]);
      K_PAIR_DZ: return 32'(bank.pair_dz[e.i]);
      K_GAP_BASE: return 32'(bank.gap_base[e.i]);
      K_RINV_MAX: return 32'(bank.rinv_max[e.i]);
      K_Z0_MAX: return 32'(bank.z0_max[e.i]);
      K_GAP_RECIP: return 32'(bank.gap_recip[e.i][e.j]);
      K_WIN_PHI: return 32'(bank.win_phi[e.i][e.j]);
      K_WIN_Z: return 32'(bank.win_z[e.i][e.j]);
      K_MATCH_QUOTA: return 32'(bank.match_quota[e.i][e.j]);
      K_FIT_QUOTA: return 32'(bank.fit_quota[e.i][e.j]);
      K_VAR_PHI: return 32'(bank.var_phi[e.i]);
      K_VAR_Z: return 32'(bank.var_z[e.i]);
      K_COV_INIT: return 32'(bank.cov_init[e.i][e.j]);
      K_REGION_CAP: return 32'(bank.region_cap[e.i]);
      default: return 32'(bank.fit_recip[e.i]);
    endcase
  endfunction

  function automatic void bank_write(inout const_bank_t bank, input entry_t e,
                                     input logic [31:0] value);
    case (e.kind)
      K_RADIUS: bank.radius[e.i] = value[11:0];
      K_EDGE_BAND: bank.edge_band = value[12:0];
      K_Z_BAND: bank.z_band = value[13:0];
      K_MIN_LAYERS: bank.min_layers = value[2:0];
      K_Q_CHI2_TIGHT: bank.q_chi2_tight = value[15:0];
      K_Q_CHI2_LOOSE: bank.q_chi2_loose = value[15:0];
      K_Q_HITS: bank.q_hits = value[2:0];
      K_WEIGHT: bank.weight[e.i] = value[3:0];
      K_PAIR_DPHI: bank.pair_dphi[e.i] = value[15:0];
      K_PAIR_DZ: bank.pair_dz[e.i] = value[15:0];
      K_GAP_BASE: bank.gap_base[e.i] = value[12:0];
      K_RINV_MAX: bank.rinv_max[e.i] = value[16:0];
      K_Z0_MAX: bank.z0_max[e.i] = value[16:0];
      K_GAP_RECIP: bank.gap_recip[e.i][e.j] = value[17:0];
      K_WIN_PHI: bank.win_phi[e.i][e.j] = value[15:0];
      K_WIN_Z: bank.win_z[e.i][e.j] = value[15:0];
      K_MATCH_QUOTA: bank.match_quota[e.i][e.j] = value[4:0];
      K_FIT_QUOTA: bank.fit_quota[e.i][e.j] = value[3:0];
      K_VAR_PHI: bank.var_phi[e.i] = value[23:0];
      K_VAR_Z: bank.var_z[e.i] = value[23:0];
      K_COV_INIT: bank.cov_init[e.i][e.j] = value[23:0];
      K_REGION_CAP: bank.region_cap[e.i] = value[6:0];
      default: bank.fit_recip[e.i] = value[17:0];
    endcase
  endfunction

  // constants check on a bank, lowest failing code
  function automatic int unsigned check_code(const_bank_t bank, int unsigned num_types);
    int unsigned weight_sum;
    int unsigned cap_sum;
    int unsigned whole;
    for (int r = 0; r < 8; r++) begin
      int unsigned quota_sum;
      quota_sum = 0;
      for (int s = 0; s < int'(num_types); s++) quota_sum += bank.fit_quota[r][s];
      if (quota_sum > 12) return 1;
    end
    weight_sum = 0;
    for (int s = 0; s < int'(num_types); s++) begin
      if (bank.weight[s] == 0) return 2;
      weight_sum += bank.weight[s];
    end
    if (8 * weight_sum > 112) return 2;
    cap_sum = 0;
    for (int r = 0; r < 8; r++) cap_sum += bank.region_cap[r];
    if (cap_sum > 64) return 3;
    // code 4 on the 14 grants of one region
    if (num_types * 4 > 14) begin
      whole = 14 / weight_sum;
      for (int s = 0; s < int'(num_types); s++) begin
        int unsigned w;
        int unsigned rest;
        w = bank.weight[s];
        rest = 14 - whole * weight_sum;
        if (whole * w + ((w < rest) ? w : rest) > 4) return 4;
      end
    end
    return 0;
  endfunction

  // A bank that passes the check, with random contents elsewhere. The weights add up to 14 at
  // most, and where the weight check applies they are at most 2, or at most 4 when they add up
  // to 14.
  function automatic void make_passing(inout const_bank_t bank, input int unsigned num_types);
    int unsigned extra;
    int unsigned most;
    for (int r = 0; r < 8; r++) begin
      int unsigned room;
      room = 12;
      for (int s = 0; s < int'(num_types); s++) begin
        bank.fit_quota[r][s] = 4'($urandom_range(0, (room < 6) ? room : 6));
        room -= bank.fit_quota[r][s];
      end
      bank.region_cap[r] = 7'($urandom_range(0, 8));
    end
    extra = $urandom_range(0, 14 - num_types);
    most  = (8 * num_types * 4 <= 112) ? 7 : (extra == 14 - num_types) ? 4 : 2;
    for (int s = 0; s < int'(num_types); s++) bank.weight[s] = 4'd1;
    while (extra > 0) begin
      int unsigned s;
      s = $urandom_range(0, num_types - 1);
      while (bank.weight[s] >= most) s = (s + 1) % num_types;
      bank.weight[s] += 4'd1;
      extra--;
    end
  endfunction

endpackage
