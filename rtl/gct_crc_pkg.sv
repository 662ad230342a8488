package gct_crc_pkg;

  import gct_pkg::CrcW;
  import gct_pkg::stub_word_t;

  localparam int unsigned FrameW = 32;
  localparam int unsigned StubWordW = $bits(stub_word_t);

  localparam logic [CrcW-1:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [CrcW-1:0] CrcInit = 32'hFFFF_FFFF;

  // the loops unroll into one xor tree per state bit
  function automatic logic [CrcW-1:0] crc_next32(input logic [CrcW-1:0] state,
                                                 input logic [FrameW-1:0] data);
    logic [CrcW-1:0] next;
    next = state;
    for (int i = FrameW - 1; i >= 0; i--) begin
      next = {next[CrcW-2:0], 1'b0} ^ ((next[CrcW-1] ^ data[i]) ? CrcPoly : '0);
    end
    return next;
  endfunction

  function automatic logic [CrcW-1:0] crc_next64(input logic [CrcW-1:0] state,
                                                 input logic [StubWordW-1:0] data);
    logic [CrcW-1:0] next;
    next = state;
    for (int i = StubWordW - 1; i >= 0; i--) begin
      next = {next[CrcW-2:0], 1'b0} ^ ((next[CrcW-1] ^ data[i]) ? CrcPoly : '0);
    end
    return next;
  endfunction

endpackage
