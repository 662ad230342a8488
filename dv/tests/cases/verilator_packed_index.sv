// Under Verilator 5.052 a write to a packed array element past its last index changes other bits,
// or the variable stored next to it, instead of being ignored. gct_match_engine makes such writes
// before its first pass, where done_stype_q holds no seed type and the stub index taken from it can
// pass the last layer, and the seed register of the first engine was seen to change that way. The
// workaround, built with +define+WORKAROUND, skips an index past the last element.
module verilator_packed_index;

  typedef struct packed {
    logic [3:0]       hit;
    logic [3:0][15:0] stub;
  } cand_t;

  logic  [2:0] index;
  cand_t [1:0] cand;

  always_comb begin
    cand = '0;
`ifdef WORKAROUND
    if (32'(index) < 4) begin
      cand[1].stub[index] = 16'hffff;
      cand[1].hit[index]  = 1'b1;
    end
`else
    cand[1].stub[index] = 16'hffff;
    cand[1].hit[index]  = 1'b1;
`endif
  end

  initial begin
    index = 3'd7;
    #1;

    $display("cand %h", cand);
    if (cand != '0) begin
      $display("FAIL a write past the last element changed the word");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
