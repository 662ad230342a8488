// verilog_syntax: parse-as-module-body
localparam int unsigned NumTypes = NumSeedTypes;

logic clk = 1'b0;
logic rst_n = 1'b0;

always #1 clk = ~clk;

// dut
logic                       psel;
logic                       penable;
logic                       pwrite;
logic        [ApbAddrW-1:0] paddr;
logic        [ApbDataW-1:0] pwdata;
logic        [ApbDataW-1:0] prdata;
logic                       pready;
logic                       pslverr;
logic                       irq;
vote_t                      vote;
logic                       lnk_valid;
logic        [    EvtW-1:0] lnk_event;
link_err_t                  lnk_err         [NumLinks];
reg_req_t                   mon_req;
reg_rsp_t                   mon_rsp;
logic        [NumLinks-1:0] link_enable;
logic        [   LinkW-1:0] align_threshold;
win_t                       win             [NumSteps];
const_bank_t                cfg             [       2];
const_wr_t                      const_wr;

tb_const_copy u_const_copy (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .const_wr_i(const_wr),
    .banks_o   (cfg)
);

// the monitor answers counter accesses with zero
always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    mon_rsp <= '0;
  end else begin
    mon_rsp.ready <= mon_req.valid & !mon_rsp.ready;
    mon_rsp.rdata <= '0;
    mon_rsp.err   <= 1'b0;
  end
end

gct_ctrl #(
    .NumTypes(NumTypes),
    .Build   (BUILD_PROMPT)
) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .paddr_i          (paddr),
    .pwdata_i         (pwdata),
    .pstrb_i          ('1),
    .pprot_i          ('0),
    .prdata_o         (prdata),
    .pready_o         (pready),
    .pslverr_o        (pslverr),
    .irq_o            (irq),
    .vote_i           (vote),
    .lnk_rpt_valid_i  (lnk_valid),
    .lnk_rpt_event_i  (lnk_event),
    .lnk_err_i        (lnk_err),
    .mon_irq_i        (1'b0),
    .mon_req_o        (mon_req),
    .mon_rsp_i        (mon_rsp),
    .link_enable_o    (link_enable),
    .align_threshold_o(align_threshold),
    .win_o            (win),
    .const_wr_o       (const_wr)
);

ctrl_apb_master u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
);

ctrl_model #(
    .NumTypes(NumTypes)
) u_model (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .paddr_i    (paddr),
    .pwdata_i   (pwdata),
    .prdata_i   (prdata),
    .pready_i   (pready),
    .pslverr_i  (pslverr),
    .irq_i      (irq),
    .win_i      (win),
    .cfg_i      (cfg),
    .vote_o     (vote),
    .lnk_valid_o(lnk_valid),
    .lnk_event_o(lnk_event),
    .lnk_err_o  (lnk_err)
);

task automatic fail(input string what);
  $display("FAIL %s (cycle %0d)", what, u_apb.cycle);
  $fatal(1);
endtask

always @(posedge clk) begin
  if (u_apb.cycle > WatchdogCycles) fail("watchdog");
end
