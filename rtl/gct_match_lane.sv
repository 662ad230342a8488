`include "gct_assert.svh"

module gct_match_lane
  import gct_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // compare stage
    input mem_stream_t               x_row_i,
    input logic signed [   ParW-1:0] x_phi_i,
    input logic signed [   ParW-1:0] x_z_i,
    input logic        [WindowW-1:0] x_win_phi_i,
    input logic        [WindowW-1:0] x_win_z_i,

    // select stage, one cycle later
    input logic                 y_valid_i,
    input logic                 y_first_i,
    input logic  [    RowW-1:0] y_row_i,
    input stub_t [MemBanks-1:0] y_entry_i,

    output logic  best_valid_o,
    output stub_t best_stub_o
);

  localparam int unsigned BankW = $clog2(MemBanks);
  localparam int unsigned MagW = ParW + 1;
  localparam int unsigned EdgeW = ParW + 2;

  // residuals and windows
  logic [MemBanks-1:0] ok_d;
  logic [MagW-1:0] mag_d[MemBanks];

  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      logic [AddrW-1:0] addr;
      logic signed [ParW-1:0] stub_phi;
      logic signed [ParW-1:0] stub_z;
      logic signed [MagW-1:0] dphi_up;
      logic signed [MagW-1:0] dphi_down;
      logic signed [EdgeW-1:0] phi_over;
      logic signed [EdgeW-1:0] phi_under;
      logic signed [EdgeW-1:0] z_over;
      logic signed [EdgeW-1:0] z_under;

      addr = {x_row_i.row, BankW'(b)};
      stub_phi = ParW'({x_row_i.entry[b].phi, 2'b00});
      stub_z = ParW'({x_row_i.entry[b].z, 3'b000});

      dphi_up = MagW'(stub_phi) - MagW'(x_phi_i);
      dphi_down = MagW'(x_phi_i) - MagW'(stub_phi);
      mag_d[b] = dphi_up[MagW-1] ? dphi_down : dphi_up;

      phi_over = EdgeW'(stub_phi) - EdgeW'(x_phi_i) - EdgeW'($signed({1'b0, x_win_phi_i}));
      phi_under = EdgeW'(x_phi_i) - EdgeW'(stub_phi) - EdgeW'($signed({1'b0, x_win_phi_i}));
      z_over = EdgeW'(stub_z) - EdgeW'(x_z_i) - EdgeW'($signed({1'b0, x_win_z_i}));
      z_under = EdgeW'(x_z_i) - EdgeW'(stub_z) - EdgeW'($signed({1'b0, x_win_z_i}));

      ok_d[b] = x_row_i.valid && (CountW'(addr) < x_row_i.count) && phi_over <= 0
                && phi_under <= 0 && z_over <= 0 && z_under <= 0;
    end
  end

  logic [MemBanks-1:0] ok_q;
  logic [MagW-1:0] mag_q[MemBanks];

  always_ff @(posedge clk_i) begin
    ok_q  <= ok_d;
    mag_q <= mag_d;
  end

  // best stub so far
  logic                 best_valid_q;
  logic  [    MagW-1:0] best_mag_q;
  logic  [   AddrW-1:0] best_addr_q;
  stub_t                best_stub_q;

  logic                 held;
  logic  [MemBanks-1:0] beats_best;
  logic  [MemBanks-1:0] wins;

  assign held = best_valid_q && !y_first_i;

  // an entry wins when it beats every other entry of the row and the held stub, smaller
  // residual first and lower address on a tie
  always_comb begin
    for (int b = 0; b < MemBanks; b++) begin
      logic [AddrW-1:0] addr;
      addr = {y_row_i, BankW'(b)};
      beats_best[b] = !held || mag_q[b] < best_mag_q
                      || (mag_q[b] == best_mag_q && addr < best_addr_q);
      wins[b] = ok_q[b] && beats_best[b];
      for (int o = 0; o < MemBanks; o++) begin
        if (o < b) begin
          wins[b] = wins[b] && !(ok_q[o] && mag_q[o] <= mag_q[b]);
        end else if (o > b) begin
          wins[b] = wins[b] && !(ok_q[o] && mag_q[o] < mag_q[b]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else if (y_valid_i) begin
      best_valid_q <= held || (|wins);
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_valid_i) begin
      for (int b = 0; b < MemBanks; b++) begin
        if (wins[b]) begin
          best_mag_q  <= mag_q[b];
          best_addr_q <= {y_row_i, BankW'(b)};
          best_stub_q <= y_entry_i[b];
        end
      end
    end
  end

  assign best_valid_o = best_valid_q;
  assign best_stub_o  = best_stub_q;

  `GCT_ASSERT(one_winner, y_valid_i |-> $onehot0(wins))

endmodule
