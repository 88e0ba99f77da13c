// LFPS engine checks

// The reset both resets the design and disables the assertions here
/* verilator lint_off SYNCASYNCNET */

module az_lfps_sva #(
    parameter integer GEN2_EN = 1,
    parameter integer TIMER_SCALE = 0
) (
    input wire       clk,
    input wire       rst_n,
    input wire       tb_tick,
    input wire [2:0] mode,
    input wire [1:0] gen_class,
    input wire [1:0] gen_class_q,
    input wire       gen_ending_q,
    input wire       gen_end_start,
    input wire       ping_active_q,
    input wire       lbpm_tx_lfps,
    input wire [1:0] lp_lfps_tx,
    input wire       lfps_rx_env,
    input wire       rx_lfps_q,
    input wire       phy_tx_lfps,
    input wire       lfps_poll_burst_end,
    input wire [4:0] lfps_poll_sent,
    input wire [4:0] lfps_poll_sent_after_rx,
    input wire [4:0] lfps_poll_rx_count,
    input wire       lfps_scd1_rx,
    input wire       lfps_scd2_rx,
    input wire [4:0] lfps_scd_rx_count,
    input wire       lfps_lbpm_rx_valid,
    input wire [3:0] lfps_lbpm_sent,
    input wire       lfps_rx_exit,
    input wire       lfps_rx_ping,
    input wire       lfps_tx_busy,
    input wire       lfps_warm_reset,
    input wire       lfps_warm_reset_active
);

  // Shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "az_timers.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] GEN_POLL = 2'd1;
  localparam logic [1:0] LP_EXIT = 2'd1;
  localparam logic [1:0] LP_WAKE = 2'd2;

  reg     tx_lfps_q;
  reg     ping_q;
  integer burst_ticks_q;
  integer ping_ticks_q;
  integer idle_ticks_q;
  integer rx_ticks_q;
  wire    only_poll;
  wire    quiet;

  // Polling.LFPS alone drives the line
  assign only_poll = (gen_class == GEN_POLL) && (gen_class_q == GEN_POLL) && !lbpm_tx_lfps &&
                     !ping_active_q && (lp_lfps_tx == 2'd0);

  // Nothing asks for LFPS
  assign quiet = (mode == 3'd0) && !gen_ending_q && !gen_end_start && (lp_lfps_tx == 2'd0) &&
                 !ping_active_q;

  // Measure transmitted bursts, Ping.LFPS and idle in ticks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_lfps_q     <= 1'b0;
      ping_q        <= 1'b0;
      burst_ticks_q <= 0;
      ping_ticks_q  <= 0;
      idle_ticks_q  <= 0;
    end else begin
      tx_lfps_q <= phy_tx_lfps;
      ping_q    <= ping_active_q;
      if (phy_tx_lfps && !tx_lfps_q) begin
        burst_ticks_q <= 0;
      end else if (phy_tx_lfps && tb_tick) begin
        burst_ticks_q <= burst_ticks_q + 1;
      end
      if (ping_active_q && !ping_q) begin
        ping_ticks_q <= 0;
      end else if (ping_active_q && tb_tick) begin
        ping_ticks_q <= ping_ticks_q + 1;
      end
      if (phy_tx_lfps) begin
        idle_ticks_q <= 0;
      end else if (tb_tick) begin
        idle_ticks_q <= idle_ticks_q + 1;
      end
    end
  end

  // Count ticks of the received envelope
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ticks_q <= 0;
    end else if (!rx_lfps_q) begin
      rx_ticks_q <= 0;
    end else if (tb_tick) begin
      rx_ticks_q <= rx_ticks_q + 1;
    end
  end

  // Time each received burst from its start, and mark one of the exit length
  integer rx_since_q;
  reg     rx_long_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_since_q <= 1000;
      rx_long_q  <= 1'b0;
    end else if (lfps_rx_env && !rx_lfps_q) begin
      rx_since_q <= 0;
      rx_long_q  <= 1'b0;
    end else begin
      if (tb_tick && rx_since_q < 1000) rx_since_q <= rx_since_q + 1;
      if (rx_lfps_q && rx_ticks_q + int'(tb_tick) >= int'(T_LFPS_EXIT_DETECT)) rx_long_q <= 1'b1;
    end
  end

  // The earliest exit comes 300 ns after the envelope rose, whatever the tick phase
  initial begin
    if ((int'(T_LFPS_EXIT_ANSWER) - 1) * TICK_NS < 300) begin
      $error("T_LFPS_EXIT_ANSWER of %0d ticks can answer an exit before 300 ns",
             T_LFPS_EXIT_ANSWER);
    end
  end

  // Transmit
  a_idle_without_source :
  assert property (@(posedge clk) disable iff (!rst_n) quiet ##1 quiet ##1 quiet |-> !phy_tx_lfps);

  a_poll_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      only_poll && $past(only_poll) && tx_lfps_q && !phy_tx_lfps |->
      (burst_ticks_q == int'(T_LFPS_POLL_BURST)) || (burst_ticks_q == int'(T_LFPS_POLL_BURST) - 1));

  a_continuous :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(mode) == 3'd5 && !$past(gen_ending_q) && !$past(gen_end_start) |-> phy_tx_lfps);

  a_exit_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lp_lfps_tx == LP_EXIT) || (lp_lfps_tx == LP_WAKE) |=> phy_tx_lfps && lfps_tx_busy);

  a_ping_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ping_q && !ping_active_q |-> ping_ticks_q == int'(T_PING_BURST));

  a_scd_end_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(gen_ending_q) |-> idle_ticks_q >= int'(T_SCD_END_IDLE) - 1 || lbpm_tx_lfps ||
      (lp_lfps_tx != 2'd0) || ping_active_q);

  // Counts
  a_sent_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_poll_sent > $past(lfps_poll_sent) |->
      lfps_poll_burst_end && (lfps_poll_sent == $past(lfps_poll_sent) + 5'd1));

  a_after_rx_within_sent :
  assert property (@(posedge clk) disable iff (!rst_n) lfps_poll_sent_after_rx <= lfps_poll_sent);

  a_counts_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(mode) == 3'd0 && mode == 3'd0 |->
      lfps_poll_sent == 5'd0 && lfps_poll_sent_after_rx == 5'd0 && lfps_poll_rx_count == 5'd0 &&
      lfps_scd_rx_count == 5'd0 && lfps_lbpm_sent == 4'd0);

  a_rx_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_poll_rx_count > $past(lfps_poll_rx_count) |->
      lfps_poll_rx_count == $past(lfps_poll_rx_count) + 5'd1 && $past(rx_lfps_q) && !rx_lfps_q);

  a_scd_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_scd_rx_count > $past(lfps_scd_rx_count) |->
      lfps_scd_rx_count == $past(lfps_scd_rx_count) + 5'd1 && rx_lfps_q && !$past(rx_lfps_q));

  // The small build has no SCD or LBPM
  a_no_gen2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      GEN2_EN == 0 |-> !lfps_scd1_rx && !lfps_scd2_rx && !lfps_lbpm_rx_valid &&
      lfps_lbpm_sent == 4'd0 && !lbpm_tx_lfps);

  // Receive classes
  a_exit_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_rx_exit |-> $past(rx_long_q) && $past(rx_since_q) >= int'(T_LFPS_EXIT_ANSWER));

  // Every burst of the exit length is taken as an exit from the answer time while it lasts
  a_exit_detected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_lfps_q && rx_long_q && rx_since_q >= int'(T_LFPS_EXIT_ANSWER) |=> lfps_rx_exit);

  // A burst of the exit length that ended before the answer time is still reported
  a_exit_after_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lfps_rx_env && rx_long_q && rx_since_q == int'(T_LFPS_EXIT_ANSWER) |=> lfps_rx_exit);

  a_ping_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_rx_ping |-> $past(rx_lfps_q) && !$past(lfps_rx_env) &&
      $past(rx_ticks_q) <= int'(T_PING_RX_MAX));

  a_ping_not_exit :
  assert property (@(posedge clk) disable iff (!rst_n) !(lfps_rx_ping && lfps_rx_exit));

  // Warm reset
  a_warm_reset_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_warm_reset |-> $past(rx_ticks_q) >= T_WARM_RESET_DETECT);

  a_warm_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      lfps_warm_reset |-> lfps_warm_reset_active && !$past(lfps_warm_reset_active));

  a_warm_reset_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(lfps_warm_reset_active) && !lfps_warm_reset_active |-> !rx_lfps_q);

  c_exit :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lfps_rx_exit));

  c_exit_after_short :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lfps_rx_exit) && !rx_lfps_q);

  c_ping :
  cover property (@(posedge clk) disable iff (!rst_n) lfps_rx_ping);

endmodule

bind az_lfps az_lfps_sva #(
    .GEN2_EN(GEN2_EN),
    .TIMER_SCALE(TIMER_SCALE)
) u_az_lfps_sva (
    .clk(clk),
    .rst_n(rst_n),
    .tb_tick(tb_tick),
    .mode(mode),
    .gen_class(gen_class),
    .gen_class_q(gen_class_q),
    .gen_ending_q(gen_ending_q),
    .gen_end_start(gen_end_start),
    .ping_active_q(ping_active_q),
    .lbpm_tx_lfps(lbpm_tx_lfps),
    .lp_lfps_tx(lp_lfps_tx),
    .lfps_rx_env(lfps_rx_env),
    .rx_lfps_q(rx_lfps_q),
    .phy_tx_lfps(phy_tx_lfps),
    .lfps_poll_burst_end(lfps_poll_burst_end),
    .lfps_poll_sent(lfps_poll_sent),
    .lfps_poll_sent_after_rx(lfps_poll_sent_after_rx),
    .lfps_poll_rx_count(lfps_poll_rx_count),
    .lfps_scd1_rx(lfps_scd1_rx),
    .lfps_scd2_rx(lfps_scd2_rx),
    .lfps_scd_rx_count(lfps_scd_rx_count),
    .lfps_lbpm_rx_valid(lfps_lbpm_rx_valid),
    .lfps_lbpm_sent(lfps_lbpm_sent),
    .lfps_rx_exit(lfps_rx_exit),
    .lfps_rx_ping(lfps_rx_ping),
    .lfps_tx_busy(lfps_tx_busy),
    .lfps_warm_reset(lfps_warm_reset),
    .lfps_warm_reset_active(lfps_warm_reset_active)
);
