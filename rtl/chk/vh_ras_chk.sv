// RAS checks: counters saturate, status and interrupt follow events, log bounds, and the
// scrub request handshake with its side ports
`default_nettype none
module vh_ras_chk #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire             dir_init_done,
    input wire             cfg_scrub_en,
    input wire             ras_p0_req_valid,
    input wire [SET_W-1:0] ras_p0_req_set,
    input wire             trk_ras_p0_gnt,
    input wire [     15:0] ras_llt_scrub_drop,
    input wire             lld_ras_scrub_done,
    input wire [      1:0] scrub_state,
    input wire             reg_ras_valid,
    input wire             irq,

    // Internal state
    input wire [32*32-1:0] err_cnt,
    input wire [     31:0] cnt_clear,
    input wire [ 32*4-1:0] inc_q,
    input wire [     31:0] status,
    input wire [     31:0] status_clear,
    input wire [     31:0] irq_en,
    input wire [      3:0] log_count,
    input wire             log_clear,
    input wire             first_valid
);

  a_log_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 4'd8);

  a_log_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !log_clear |=> log_count == $past(
      log_count
  ) || log_count == $past(
      log_count
  ) + 4'd1);

  a_first_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid && !log_clear |=> first_valid);

  a_first_with_log :
  assert property (@(posedge clk) disable iff (!rst_n) (log_count != 0) |-> first_valid);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(status & irq_en)));

  // Scrub request stays up with its set until granted or switched off
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_p0_req_valid && !trk_ras_p0_gnt && cfg_scrub_en && dir_init_done
      |=> ras_p0_req_valid && $stable(
      ras_p0_req_set
  ));

  localparam [1:0] SCRUB_DATA = 2'd2;

  // A granted pass keeps its set and drop mask until the data array reports its end
  a_scrub_gnt_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ras_p0_req_valid && trk_ras_p0_gnt |=> !ras_p0_req_valid && (scrub_state == SCRUB_DATA)
      && $stable(
      ras_p0_req_set
  ) && $stable(
      ras_llt_scrub_drop
  ));

  a_scrub_data_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_state == SCRUB_DATA) && !lld_ras_scrub_done |=> !ras_p0_req_valid && $stable(
      ras_p0_req_set
  ) && $stable(
      ras_llt_scrub_drop
  ));

  a_scrub_set_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (ras_p0_req_set == $past(
      ras_p0_req_set
  )) || (ras_p0_req_set == $past(
      ras_p0_req_set
  ) + 1'b1));

  a_scrub_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      lld_ras_scrub_done |-> (scrub_state == SCRUB_DATA));

  a_scrub_needs_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |=> !ras_p0_req_valid);

  genvar k;
  generate
    for (k = 0; k < 32; k = k + 1) begin : g_class
      a_cnt_saturates :
      assert property (@(posedge clk) disable iff (!rst_n)
          err_cnt[k*32+:32] == 32'hffff_ffff && !cnt_clear[k] |=> err_cnt[k*32+:32] == 32'hffff_ffff);

      a_cnt_no_decrease :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[k] |=> err_cnt[k*32+:32] >= $past(
          err_cnt[k*32+:32]
      ));

      a_cnt_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          !cnt_clear[k] && err_cnt[k*32+:32] < 32'hffff_fff0 |=>
          err_cnt[k*32+:32] == $past(
          err_cnt[k*32+:32]
      ) + $past(
          inc_q[k*4+:4]
      ));

      a_status_set :
      assert property (@(posedge clk) disable iff (!rst_n) inc_q[k*4+:4] != 0 |=> status[k]);

      a_status_sticky :
      assert property (@(posedge clk) disable iff (!rst_n)
          status[k] && !status_clear[k] |=> status[k]);
    end
  endgenerate

endmodule

bind vh_ras vh_ras_chk #(.SET_W(SET_W)) u_chk (.*);

`default_nettype wire
