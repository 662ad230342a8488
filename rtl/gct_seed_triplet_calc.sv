`include "gct_assert.svh"

module gct_seed_triplet_calc
  import gct_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic              bank_i,
    input  logic              page_i,
    input  seed_t             pair_i,
    // verilator lint_off UNUSEDSIGNAL
    // the selection offset and the late flag are spent
    input  third_pick_t       third_i,
    // only the rinv and z0 cuts of the pair columns apply here
    input  seed_cuts_t  [1:0] cuts_i,
    // the windows were applied before the selection
    input  trip_cuts_t  [1:0] trip_cuts_i,
    // verilator lint_on UNUSEDSIGNAL
    input  trip_gain_t  [1:0] trip_gain_i,
    output logic              valid_o,
    output logic              pass_o,
    output logic              page_o,
    output seed3_t            seed_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned Carry = Stages - 1;
  localparam int unsigned ProdRW = ParW + RadiusW + 1;
  localparam int unsigned GainW = TripGainW + 1;
  localparam int unsigned ProdGW = ParW + GainW;
  localparam int unsigned SumW = ParW + 8;
  localparam int unsigned WideW = 40;
  localparam int unsigned CutCmpW = ParW + 1;

  localparam int unsigned LineShift = 12;
  localparam int unsigned D0Shift = 10;
  localparam int unsigned CorrShift = 12;
  localparam int unsigned PhiScale = 2;

  function automatic logic signed [ParW-1:0] sat_par(input logic signed [WideW-1:0] value);
    logic signed [WideW-1:0] upper;
    logic signed [ ParW-1:0] result;
    upper = value >>> (ParW - 1);
    if (upper == '0 || upper == '1) begin
      result = value[ParW-1:0];
    end else begin
      result = value[WideW-1] ? {1'b1, {(ParW - 1) {1'b0}}} : {1'b0, {(ParW - 1) {1'b1}}};
    end
    return result;
  endfunction

  function automatic logic within_cut(input logic signed [ParW-1:0] value,
                                      input logic [CutW-1:0] limit);
    logic signed [CutCmpW-1:0] wide;
    logic signed [CutCmpW-1:0] bound;
    wide  = CutCmpW'(value);
    bound = $signed(CutCmpW'(limit));
    return (wide <= bound) && (wide >= -bound);
  endfunction

  // carried along the pipe
  logic        [    Stages-1:0] valid_q;
  logic        [     Carry-1:0] bank_q;
  logic        [     Carry-1:0] page_q;
  logic        [     Carry-1:0] hit_q;
  seed_t                        pair_q      [Carry];
  logic        [     AddrW-1:0] third_addr_q[Carry];
  logic signed [PhiStoredW-1:0] third_phi_q [    2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    bank_q          <= {bank_q[Carry-2:0], bank_i};
    page_q          <= {page_q[Carry-2:0], page_i};
    hit_q           <= {hit_q[Carry-2:0], third_i.hit};
    pair_q[0]       <= pair_i;
    third_addr_q[0] <= third_i.addr;
    third_phi_q[0]  <= third_i.phi;
    third_phi_q[1]  <= third_phi_q[0];
    for (int k = 1; k < Carry; k++) begin
      pair_q[k]       <= pair_q[k-1];
      third_addr_q[k] <= third_addr_q[k-1];
    end
  end

  // pair line at the third stub
  logic signed [ RadiusW:0] radius_signed;
  logic signed [ProdRW-1:0] line_prod_q;
  logic                     z0_pass_q     [Carry];

  assign radius_signed = $signed({1'b0, third_i.r});

  always_ff @(posedge clk_i) begin
    line_prod_q  <= ProdRW'(pair_i.par.rinv) * ProdRW'(radius_signed);
    z0_pass_q[0] <= within_cut(pair_i.par.z0, cuts_i[bank_i].z0_max);
    for (int k = 1; k < Carry; k++) begin
      z0_pass_q[k] <= z0_pass_q[k-1];
    end
  end

  logic signed [SumW-1:0] line_sum;
  logic signed [ParW-1:0] line_q;

  assign line_sum = SumW'(pair_q[0].par.phi0) - SumW'(line_prod_q >>> LineShift);

  always_ff @(posedge clk_i) begin
    line_q <= sat_par(WideW'(line_sum));
  end

  // third stub residual
  logic signed [SumW-1:0] e3_sum;
  logic signed [ParW-1:0] e3_q;

  assign e3_sum = (SumW'(third_phi_q[1]) <<< PhiScale) - SumW'(line_q);

  always_ff @(posedge clk_i) begin
    e3_q <= sat_par(WideW'(e3_sum));
  end

  // impact parameter
  logic signed [ GainW-1:0] d0_gain;
  logic signed [ProdGW-1:0] d0_prod_q;
  logic signed [  ProdGW:0] d0_neg;
  logic signed [  ParW-1:0] d0_q;

  assign d0_gain = $signed({1'b0, trip_gain_i[bank_q[2]].d0_gain});
  assign d0_neg  = -((ProdGW + 1)'(d0_prod_q));

  always_ff @(posedge clk_i) begin
    d0_prod_q <= ProdGW'(e3_q) * ProdGW'(d0_gain);
    d0_q      <= sat_par(WideW'(d0_neg >>> D0Shift));
  end

  // corrections from d0
  logic signed [ GainW-1:0] rinv_corr;
  logic signed [ GainW-1:0] phi0_corr;
  logic signed [ProdGW-1:0] rinv_prod_q;
  logic signed [ProdGW-1:0] phi0_prod_q;
  logic signed [  ParW-1:0] d0_out_q    [2];
  logic                     d0_pass_q   [2];

  assign rinv_corr = $signed({1'b0, trip_gain_i[bank_q[4]].rinv_corr});
  assign phi0_corr = $signed({1'b0, trip_gain_i[bank_q[4]].phi0_corr});

  always_ff @(posedge clk_i) begin
    rinv_prod_q  <= ProdGW'(d0_q) * ProdGW'(rinv_corr);
    phi0_prod_q  <= ProdGW'(d0_q) * ProdGW'(phi0_corr);
    d0_out_q[0]  <= d0_q;
    d0_pass_q[0] <= within_cut(d0_q, trip_cuts_i[bank_q[4]].d0_max);
    d0_out_q[1]  <= d0_out_q[0];
    d0_pass_q[1] <= d0_pass_q[0];
  end

  // corrected helix
  logic signed [SumW-1:0] rinv_sum;
  logic signed [SumW-1:0] phi0_sum;
  logic signed [ParW-1:0] rinv_q;
  logic signed [ParW-1:0] phi0_q;

  assign rinv_sum = SumW'(pair_q[5].par.rinv) + SumW'(rinv_prod_q >>> CorrShift);
  assign phi0_sum = SumW'(pair_q[5].par.phi0) + SumW'(phi0_prod_q >>> CorrShift);

  always_ff @(posedge clk_i) begin
    rinv_q <= sat_par(WideW'(rinv_sum));
    phi0_q <= sat_par(WideW'(phi0_sum));
  end

  // cuts
  always_ff @(posedge clk_i) begin
    pass_o <= hit_q[Carry-1] && z0_pass_q[Carry-1] && d0_pass_q[1] && within_cut(
        rinv_q, cuts_i[bank_q[Carry-1]].rinv_max
    );
    page_o <= page_q[Carry-1];
    seed_o.par.rinv <= rinv_q;
    seed_o.par.phi0 <= phi0_q;
    seed_o.par.tanl <= pair_q[Carry-1].par.tanl;
    seed_o.par.z0 <= pair_q[Carry-1].par.z0;
    seed_o.par.d0 <= d0_out_q[1];
    seed_o.inner_addr <= pair_q[Carry-1].inner_addr;
    seed_o.outer_addr <= pair_q[Carry-1].outer_addr;
    seed_o.third_addr <= third_addr_q[Carry-1];
  end

  assign valid_o = valid_q[Stages-1];

  `GCT_ASSERT(seed_known, valid_o |-> !$isunknown({pass_o, page_o, seed_o}))

endmodule
