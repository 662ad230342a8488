module gct_router_mem_stored
  import gct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ RegionW-1:0] region_i,
    input logic [NumLinks-1:0] req_i,
    input logic [NumLinks-1:0] primary_i,
    input logic [NumLinks-1:0] upper_i,

    input logic count_valid_i,
    input logic count_first_i,
    input logic write_valid_i,
    input logic write_first_i,
    input logic write_last_i,

    input stub_t                             copy_i[NumLinks],
    input logic  [NumLinks-1:0][RegionW-1:0] home_i,

    output mem_wr_t              wr_o          [MemBanks],
    output logic    [CountW-1:0] count_o,
    output logic    [TruncW-1:0] port_trunc_o,
    output logic    [TruncW-1:0] budget_trunc_o
);

  mem_wr_t wr[MemBanks];

  gct_router_mem u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .region_i      (region_i),
      .req_i         (req_i),
      .primary_i     (primary_i),
      .upper_i       (upper_i),
      .count_valid_i (count_valid_i),
      .count_first_i (count_first_i),
      .write_valid_i (write_valid_i),
      .write_first_i (write_first_i),
      .write_last_i  (write_last_i),
      .copy_i        (copy_i),
      .home_i        (home_i),
      .wr_o          (wr),
      .count_o       (count_o),
      .port_trunc_o  (port_trunc_o),
      .budget_trunc_o(budget_trunc_o)
  );

  // the stub memory stores the row and data of a bank only while its enable is high
  for (genvar b = 0; b < MemBanks; b++) begin : g_bank
    assign wr_o[b] = wr[b].en ? wr[b] : '0;
  end

endmodule
