// Testbench probe that logs the spectrum points stage B hands to the search sequencer.
module fg_tb_probe
  import fg_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  sub_start,
    input logic    [  SEQ_W-1:0] sub_seq,
    input logic                  sub_track,
    input logic                  pval_valid,
    input logic    [PCODE_W-1:0] pval_pcode,
    input logic    [ANGLE_W-1:0] pval_az,
    input logic    [ANGLE_W-1:0] pval_el,
    input logic    [ META_W-1:0] pval_meta,
    input logic                  result_valid,
    input logic                  result_ready,
    input record_t               result_record
);

  // The plusarg is read once, so a run without it only tests one bit a clock.
  bit               enabled = 1'b0;
  int               handle = 0;
  logic [SEQ_W-1:0] seq = '0;

  initial begin
    string work;
    enabled = $test$plusargs("probe_points");
    if (enabled) begin
      if (!$value$plusargs("work=%s", work)) work = ".";
      handle = $fopen({work, "/probe_points.txt"}, "w");
      if (handle == 0) $fatal(1, "probe: cannot open %s/probe_points.txt", work);
    end
  end

  // One line a dwell start, one a returned point and one a result:
  // S seq track
  // P seq pass window recentre first_window first_column last row az el code
  // R seq flags sources, then az el code of every source slot
  always @(posedge clk_i) begin
    if (enabled && rst_ni === 1'b1) begin
      if (sub_start === 1'b1) begin
        seq = sub_seq;
        $fdisplay(handle, "S %0d %0d", sub_seq, sub_track);
      end
      if (pval_valid === 1'b1) begin
        $fdisplay(handle, "P %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %08h", seq, pval_meta[15:14],
                  pval_meta[13:11], pval_meta[7], pval_meta[10], pval_meta[9], pval_meta[8],
                  pval_meta[6:0], pval_az, pval_el, pval_pcode);
      end
      if (result_valid === 1'b1 && result_ready === 1'b1) begin
        $fwrite(handle, "R %0d %0d %0d", result_record.seq, result_record.flags,
                result_record.sources);
        for (int source = 0; source < M_LIMIT; source++) begin
          $fwrite(handle, " %0d %0d %08h", result_record.az[source], result_record.el[source],
                  result_record.depth[source]);
        end
        $fwrite(handle, "\n");
      end
    end
  end

  final begin
    if (handle != 0) $fclose(handle);
  end

endmodule

bind fg_doa fg_tb_probe u_tb_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sub_start    (sub.start),
    .sub_seq      (sub.ctx.seq),
    .sub_track    (sub.ctx.desc.track),
    .pval_valid   (pval.valid),
    .pval_pcode   (pval.pcode),
    .pval_az      (pval.az),
    .pval_el      (pval.el),
    .pval_meta    (pval.meta),
    .result_valid (cmpl_result.valid),
    .result_ready (cmpl_result.ready),
    .result_record(cmpl_result.record)
);
