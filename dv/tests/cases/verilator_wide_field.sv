// Under Verilator 5.052 the stype field of out_q keeps its old value. The register is wider than 64
// bits, its fields are assigned one by one under a reset and an enable, the field straddles a
// 32-bit word and the field beside it comes from a variable select. In gct_cand_buf, line coverage
// brings the fault out. The build is correct with -fno-expand or -fno-gate. The workaround, built
// with +define+WORKAROUND, forms the word in a combinational block and registers it whole.
module verilator_wide_field;

  typedef struct packed {
    logic [2:0] region;
    logic [3:0] stype;
    logic [3:0] index;
  } cid_t;

  typedef struct packed {
    cid_t        cid;
    logic [59:0] data;
  } word_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b1;
  logic               enable;
  logic  [ 7:0]       pos_q;
  logic  [ 1:0]       seed_q;
  logic  [ 3:0][59:0] row_q;
  logic  [59:0]       data_sel;
  word_t              out_q;

  always #5 clk = ~clk;

  assign data_sel = row_q[seed_q];

`ifdef WORKAROUND
  word_t word;

  always_comb begin
    word            = '0;
    word.cid.region = 3'd0;
    word.cid.stype  = pos_q[7:4];
    word.cid.index  = pos_q[3:0];
    word.data       = data_sel;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else if (enable) begin
      out_q <= word;
    end
  end
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else if (enable) begin
      out_q.cid.region <= 3'd0;
      out_q.cid.stype  <= pos_q[7:4];
      out_q.cid.index  <= pos_q[3:0];
      out_q.data       <= data_sel;
    end
  end
`endif

  initial begin
    enable = 1'b0;
    pos_q  = 8'h10;
    seed_q = '0;
    row_q  = '1;
    @(negedge clk) enable = 1'b1;
    @(negedge clk);

    $display("stype %0d index %0d data %h", out_q.cid.stype, out_q.cid.index, out_q.data);
    if (out_q.cid.stype != 4'd1 || out_q.cid.index != 4'd0 || out_q.data != '1) begin
      $display("FAIL stype 1, index 0 and data all ones expected");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
