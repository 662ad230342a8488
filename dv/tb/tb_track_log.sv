`include "gct_assert.svh"

module tb_track_log
  import gct_pkg::*;
  import tb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              tvalid_i,
    input logic              tready_i,
    input logic [TrackW-1:0] tdata_i,
    input logic              tlast_i
);

  int file = 0;
  bit first_q;

  initial begin
    string path;
    if ($value$plusargs("TRACKS=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) fail($sformatf("cannot open %s", path));
    end
  end

  // words in flight at a reset are lost, so the next word is a header again
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (tvalid_i && tready_i) begin
      if (file != 0) begin
        $fdisplay(file, "%s %032h", first_q ? "header" : "track", tdata_i);
        if (tlast_i) $fflush(file);
      end
      first_q <= tlast_i;
    end
  end

  final if (file != 0) $fclose(file);

  `GCT_ASSERT(LoggedWordKnown, tvalid_i && tready_i |-> !$isunknown({tdata_i, tlast_i}))

endmodule
