// LFPS engine and low-power state testbench

`timescale 1ps / 1ps

module tb_lfps;

  parameter int GEN2_EN = 1;
  parameter int TIMER_SCALE = 0;

  `include "az_ltssm_states.vh"

  // Limits of USB 3.2, in ns, for what the port sends
  localparam real POLL_BURST_MIN = 600.0;
  localparam real POLL_BURST_MAX = 1400.0;
  localparam real POLL_REPEAT_MIN = 6000.0;
  localparam real POLL_REPEAT_MAX = 14000.0;
  localparam real SCD0_MIN = 6000.0;
  localparam real SCD0_MAX = 9000.0;
  localparam real SCD1_MIN = 11000.0;
  localparam real SCD1_MAX = 14000.0;
  localparam real SCD_END_IDLE_MIN = 28000.0;
  localparam real PWM_MIN = 2000.0;
  localparam real PWM_MAX = 2400.0;
  localparam real LFPS0_MIN = 500.0;
  localparam real LFPS0_MAX = 800.0;
  localparam real LFPS1_MIN = 1330.0;
  localparam real LFPS1_MAX = 1800.0;
  localparam real PING_MIN = 40.0;
  localparam real PING_MAX = 160.0;
  localparam real PING_REPEAT_MIN = 160.0e6;
  localparam real PING_REPEAT_MAX = 240.0e6;
  localparam real EXIT_DETECT = 300.0;
  localparam real ANSWER_MIN = 300.0;
  localparam real PING_RX_MAX = 200.0;
  localparam real EXIT_AFTER_RX = 600.0;
  localparam real U1_BURST_MIN = 900.0;
  localparam real U1_RESPONSE_MAX = 1200.0;
  localparam real U2_BURST_MIN = 80.0e3;
  localparam real U2_BURST_MAX = 2.0e6;
  localparam real U3_BURST_MAX = 10.0e6;
  localparam real U1_RESPONSE_START_MAX = 2000.0;
  localparam real NO_RESPONSE_U12 = 2.0e6;
  localparam real NO_RESPONSE_U3 = 10.0e6;
  localparam real U3_RETRY = 100.0e6;
  localparam real WARM_RESET_MIN = 80.0e6;
  localparam real SCALE_FLOOR = 300.0e3;
  localparam real U2_UNIT = 256.0e3;

  // Signal codes of the interface
  localparam logic [2:0] CODE_POLL = 3'd1;
  localparam logic [2:0] CODE_SCD1 = 3'd2;
  localparam logic [2:0] CODE_SCD2 = 3'd3;
  localparam logic [2:0] CODE_LBPM = 3'd4;

  typedef struct {
    real start;
    real stop;
  } burst_t;

  string test_name;
  int errors = 0;
  bit gen1 = 1'b0;

  // Clock, reset and timebase
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  wire tb_tick;

  initial #1 rst_n = 1'b0;

  always begin
    #(gen1 ? 3200 : 1600);
    clk = ~clk;
  end

  az_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .rate(!gen1),
      .tb_tick(tb_tick)
  );

  // Partner envelope and its synchronizer, as in the top
  logic phy_rx_lfps = 1'b0;
  wire lfps_rx_env;

  az_sync_bit #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(phy_rx_lfps),
      .q(lfps_rx_env)
  );

  // Stimulus of the LTSSM and the link layer
  logic ltssm_poll_lfps_en = 1'b0;
  logic [2:0] ltssm_lfps_tx = 3'd0;
  logic [7:0] ltssm_lbpm_tx = 8'd0;
  logic [4:0] ltssm_state = LT_SS_DISABLED;
  logic lth_valid = 1'b0;
  logic brg_req_valid = 1'b0;
  logic [1:0] brg_req_code = 2'd0;
  logic [7:0] u2_timeout = 8'd0;
  logic use_lp = 1'b0;
  logic [1:0] tb_lp_code = 2'd0;

  wire phy_tx_lfps;
  wire lfps_poll_burst_end;
  wire [4:0] lfps_poll_sent;
  wire [4:0] lfps_poll_sent_after_rx;
  wire [4:0] lfps_poll_rx_count;
  wire lfps_scd1_rx;
  wire lfps_scd2_rx;
  wire [4:0] lfps_scd_rx_count;
  wire lfps_lbpm_rx_valid;
  wire [7:0] lfps_lbpm_rx;
  wire [3:0] lfps_lbpm_sent;
  wire lfps_rx_exit;
  wire lfps_rx_ping;
  wire lfps_tx_busy;
  wire lfps_warm_reset;
  wire lfps_warm_reset_active;
  wire [1:0] lp_lfps_tx;
  wire [1:0] lfps_lp_code;
  wire lp_u1_to_u2;
  wire lp_exit_recovery;
  wire lp_exit_inactive;
  wire lp_exit_rx_detect;

  assign lfps_lp_code = use_lp ? lp_lfps_tx : tb_lp_code;

  az_lfps #(
      .GEN2_EN(GEN2_EN),
      .TIMER_SCALE(TIMER_SCALE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tb_tick(tb_tick),
      .ltssm_poll_lfps_en(ltssm_poll_lfps_en),
      .ltssm_lfps_tx(ltssm_lfps_tx),
      .ltssm_lbpm_tx(ltssm_lbpm_tx),
      .lp_lfps_tx(lfps_lp_code),
      .lfps_rx_env(lfps_rx_env),
      .phy_tx_lfps(phy_tx_lfps),
      .lfps_poll_burst_end(lfps_poll_burst_end),
      .lfps_poll_sent(lfps_poll_sent),
      .lfps_poll_sent_after_rx(lfps_poll_sent_after_rx),
      .lfps_poll_rx_count(lfps_poll_rx_count),
      .lfps_scd1_rx(lfps_scd1_rx),
      .lfps_scd2_rx(lfps_scd2_rx),
      .lfps_scd_rx_count(lfps_scd_rx_count),
      .lfps_lbpm_rx_valid(lfps_lbpm_rx_valid),
      .lfps_lbpm_rx(lfps_lbpm_rx),
      .lfps_lbpm_sent(lfps_lbpm_sent),
      .lfps_rx_exit(lfps_rx_exit),
      .lfps_rx_ping(lfps_rx_ping),
      .lfps_tx_busy(lfps_tx_busy),
      .lfps_warm_reset(lfps_warm_reset),
      .lfps_warm_reset_active(lfps_warm_reset_active)
  );

  az_ltssm_lp #(
      .TIMER_SCALE(TIMER_SCALE)
  ) lp (
      .clk(clk),
      .rst_n(rst_n),
      .tb_tick(tb_tick),
      .ltssm_state(ltssm_state),
      .lth_valid(lth_valid),
      .brg_req_valid(brg_req_valid),
      .brg_req_code(brg_req_code),
      .u2_timeout(u2_timeout),
      .lfps_rx_exit(lfps_rx_exit),
      .lfps_tx_busy(lfps_tx_busy),
      .lp_lfps_tx(lp_lfps_tx),
      .lp_u1_to_u2(lp_u1_to_u2),
      .lp_exit_recovery(lp_exit_recovery),
      .lp_exit_inactive(lp_exit_inactive),
      .lp_exit_rx_detect(lp_exit_rx_detect)
  );

  // SuperSpeedPlus Polling handshakes on the engine's counts
  wire ssp_scd_pair_done;
  wire ssp_ss_switch;
  wire ssp_no_scd2;
  wire ssp_plain_done;
  wire ssp_lbpm_done;
  wire ssp_partner_lower;

  az_ltssm_ssp ssp (
      .clk(clk),
      .rst_n(rst_n),
      .tb_tick(tb_tick),
      .ltssm_state(ltssm_state),
      .state_entry(1'b0),
      .ltssm_lfps_tx(ltssm_lfps_tx),
      .cap_gen2(1'b1),
      .lfps_poll_burst_end(lfps_poll_burst_end),
      .lfps_poll_sent(lfps_poll_sent),
      .lfps_poll_sent_after_rx(lfps_poll_sent_after_rx),
      .lfps_poll_rx_count(lfps_poll_rx_count),
      .lfps_scd1_rx(lfps_scd1_rx),
      .lfps_scd2_rx(lfps_scd2_rx),
      .lfps_scd_rx_count(lfps_scd_rx_count),
      .lfps_lbpm_rx_valid(lfps_lbpm_rx_valid),
      .lfps_lbpm_rx(lfps_lbpm_rx),
      .lfps_lbpm_sent(lfps_lbpm_sent),
      .lfps_rx_env(lfps_rx_env),
      .ssp_scd_pair_done(ssp_scd_pair_done),
      .ssp_ss_switch(ssp_ss_switch),
      .ssp_no_scd2(ssp_no_scd2),
      .ssp_plain_done(ssp_plain_done),
      .ssp_lbpm_done(ssp_lbpm_done),
      .ssp_partner_lower(ssp_partner_lower)
  );

  //--------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------

  function automatic real now_ns();
    return $realtime / 1000.0;
  endfunction

  function automatic real scaled(real ns);
    real value;
    value = ns / (2.0 ** TIMER_SCALE);
    return value;
  endfunction

  function automatic real scaled_floor(real ns);
    real value;
    value = scaled(ns);
    return (value > SCALE_FLOOR) ? value : SCALE_FLOOR;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%0.1f ns: %s", now_ns(), message);
  endtask

  task automatic check_range(string what, real value, real low, real high);
    if (value < low || value > high) begin
      fail($sformatf("%s is %0.1f ns, outside %0.1f to %0.1f ns", what, value, low, high));
    end
  endtask

  task automatic wait_ns(real ns);
    #(ns * 1000.0);
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Record every transmitted burst
  burst_t tx_bursts[$];
  real tx_rise = -1.0;

  always @(posedge phy_tx_lfps) tx_rise = now_ns();
  always @(negedge phy_tx_lfps) begin
    if (tx_rise >= 0.0) tx_bursts.push_back('{tx_rise, now_ns()});
  end

  // Record received LBPMs, pings and low-power outcomes
  logic [7:0] rx_bytes[$];
  real ping_times[$];
  real recovery_times[$];
  real inactive_times[$];
  real u2_times[$];

  always @(posedge clk) begin
    if (lfps_lbpm_rx_valid) rx_bytes.push_back(lfps_lbpm_rx);
    if (lfps_rx_ping) ping_times.push_back(now_ns());
    if (lp_exit_recovery) recovery_times.push_back(now_ns());
    if (lp_exit_inactive) inactive_times.push_back(now_ns());
    if (lp_u1_to_u2) u2_times.push_back(now_ns());
    if (lp_exit_rx_detect) fail("lp_exit_rx_detect asserted");
  end

  task automatic clear_records();
    tx_bursts.delete();
    rx_bytes.delete();
    ping_times.delete();
    recovery_times.delete();
    inactive_times.delete();
    u2_times.delete();
  endtask

  // Partner bursts
  task automatic partner_burst(real ns);
    phy_rx_lfps <= 1'b1;
    wait_ns(ns);
    phy_rx_lfps <= 1'b0;
  endtask

  task automatic partner_polling(int count, real burst, real repeat_ns);
    for (int i = 0; i < count; i++) begin
      partner_burst(burst);
      wait_ns(repeat_ns - burst);
    end
  endtask

  // Send SCDs least significant bit first, then the closing burst
  task automatic partner_scd(logic [3:0] bits, int count, real burst, real zero, real one);
    for (int s = 0; s < count; s++) begin
      for (int b = 0; b < 4; b++) begin
        partner_burst(burst);
        wait_ns((bits[b] ? one : zero) - burst);
      end
    end
    partner_burst(burst);
    wait_ns(2.0 * SCD1_MAX);
  endtask

  task automatic partner_delimiter(real pwm);
    partner_burst(pwm);
    wait_ns(pwm);
  endtask

  task automatic partner_byte(logic [7:0] value, int bits, real pwm, real zero, real one);
    for (int b = 0; b < bits; b++) begin
      partner_burst(value[b%8] ? one : zero);
      wait_ns(pwm - (value[b%8] ? one : zero));
    end
  endtask

  // Classify a transmitted LBPM burst by the limits of USB 3.2
  function automatic int lbpm_symbol(real length);
    if (length >= LFPS0_MIN && length <= LFPS0_MAX) return 0;
    if (length >= LFPS1_MIN && length <= LFPS1_MAX) return 1;
    if (length >= PWM_MIN && length <= PWM_MAX) return 2;
    return -1;
  endfunction

  //--------------------------------------------------------------------
  // LFPS engine tests
  //--------------------------------------------------------------------

  task automatic test_poll_tx();
    $display("[tb] Polling.LFPS bursts and repeat");
    clear_records();
    ltssm_lfps_tx <= CODE_POLL;
    wait_ns(305.0e3);
    if (lfps_poll_sent < 5'd25) fail($sformatf("only %0d bursts counted", lfps_poll_sent));
    ltssm_lfps_tx <= 3'd0;
    cycles(4);
    if (lfps_poll_sent != 5'd0) fail("burst count not cleared");
    if (tx_bursts.size() < 25) fail($sformatf("only %0d bursts sent", tx_bursts.size()));
    foreach (tx_bursts[i]) begin
      check_range("Polling.LFPS tBurst", tx_bursts[i].stop - tx_bursts[i].start, POLL_BURST_MIN,
                  POLL_BURST_MAX);
      if (i > 0) begin
        check_range("Polling.LFPS tRepeat", tx_bursts[i].start - tx_bursts[i-1].start,
                    POLL_REPEAT_MIN, POLL_REPEAT_MAX);
      end
    end

    // Received bursts are counted while they are valid, and an overlong one starts again
    ltssm_lfps_tx <= CODE_POLL;
    partner_polling(5, 1000.0, 10000.0);
    if (lfps_poll_rx_count != 5'd5) fail($sformatf("%0d of 5 Polling.LFPS counted", lfps_poll_rx_count));
    partner_polling(1, 3000.0, 10000.0);
    if (lfps_poll_rx_count != 5'd0) fail("an overlong burst was counted");
    partner_polling(2, 1000.0, 10000.0);
    if (lfps_poll_rx_count != 5'd2) fail("counting did not restart after an overlong burst");
    ltssm_lfps_tx <= 3'd0;
    cycles(4);

    // Polling.LFPS received at the four corners of tBurst and tRepeat
    for (int c = 0; c < 4; c++) begin
      real burst;
      real repeat_ns;
      burst = (c < 2) ? POLL_BURST_MIN : POLL_BURST_MAX;
      repeat_ns = (c % 2 == 0) ? POLL_REPEAT_MIN : POLL_REPEAT_MAX;
      ltssm_lfps_tx <= CODE_POLL;
      wait_ns(30.0e3);
      partner_polling(4, burst, repeat_ns);
      if (lfps_poll_rx_count != 5'd4) begin
        fail($sformatf("%0d of 4 Polling.LFPS counted at %0.0f and %0.0f ns", lfps_poll_rx_count,
                       burst, repeat_ns));
      end
      if (lfps_poll_sent_after_rx == 5'd0) fail("no burst counted as sent after a received one");
      ltssm_lfps_tx <= 3'd0;
      cycles(4);
    end

    // The old enable still selects Polling.LFPS
    clear_records();
    ltssm_poll_lfps_en <= 1'b1;
    wait_ns(50.0e3);
    ltssm_poll_lfps_en <= 1'b0;
    cycles(4);
    if (tx_bursts.size() < 4) fail("ltssm_poll_lfps_en sends no Polling.LFPS");
    $display("[tb] %0d Polling.LFPS bursts checked", tx_bursts.size());
  endtask

  task automatic wait_scd_done(int count);
    for (int i = 0; i < count; i++) begin
      @(posedge clk iff lfps_poll_burst_end);
    end
  endtask

  task automatic test_scd_tx();
    int     k;
    int     bits[$];
    logic   expected[$];
    logic   [3:0] pattern;
    real    gap;
    $display("[tb] SCD1 then SCD2, end of SCD, then LBPM");
    clear_records();
    ltssm_lfps_tx <= CODE_SCD1;
    wait_scd_done(3);
    if (lfps_poll_sent != 5'd2 && lfps_poll_sent != 5'd3) begin
      fail($sformatf("SCD count %0d after three SCDs", lfps_poll_sent));
    end
    ltssm_lfps_tx <= CODE_SCD2;
    wait_scd_done(3);
    ltssm_lfps_tx <= CODE_LBPM;
    ltssm_lbpm_tx <= 8'h04;
    wait_ns(80.0e3);
    ltssm_lfps_tx <= 3'd0;
    wait_ns(20.0e3);

    // Find the end of SCD: the first idle of at least 28 us
    k = -1;
    for (int i = 0; i + 1 < tx_bursts.size(); i++) begin
      if (tx_bursts[i+1].start - tx_bursts[i].stop >= 15000.0) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      fail("no end of SCD found");
      return;
    end
    gap = tx_bursts[k+1].start - tx_bursts[k].stop;
    check_range("end of SCD idle", gap, SCD_END_IDLE_MIN, 1.0e9);
    for (int i = 0; i <= k; i++) begin
      check_range("SCD tBurst", tx_bursts[i].stop - tx_bursts[i].start, POLL_BURST_MIN,
                  POLL_BURST_MAX);
    end
    for (int i = 0; i < k; i++) begin
      real repeat_ns;
      repeat_ns = tx_bursts[i+1].start - tx_bursts[i].start;
      if (repeat_ns >= SCD0_MIN && repeat_ns <= SCD0_MAX) bits.push_back(0);
      else if (repeat_ns >= SCD1_MIN && repeat_ns <= SCD1_MAX) bits.push_back(1);
      else fail($sformatf("SCD tRepeat %0.1f ns is neither 0 nor 1", repeat_ns));
    end
    for (int s = 0; s < 6; s++) begin
      pattern = (s < 3) ? 4'b0010 : 4'b1101;
      for (int b = 0; b < 4; b++) expected.push_back(pattern[b]);
    end
    if (bits.size() != expected.size()) begin
      fail($sformatf("%0d SCD bits sent, expected %0d", bits.size(), expected.size()));
    end else begin
      foreach (bits[i]) begin
        if (bits[i] != expected[i]) fail($sformatf("SCD bit %0d is %0d", i, bits[i]));
      end
    end
    if (lbpm_symbol(tx_bursts[k+1].stop - tx_bursts[k+1].start) != 2) begin
      fail("LBPM after the end of SCD does not start with a delimiter");
    end
    $display("[tb] %0d SCD bits, end of SCD idle %0.1f us", bits.size(), gap / 1000.0);
  endtask

  task automatic test_scd_rx();
    real bursts[2];
    real zeros[2];
    real ones[2];
    bursts = '{POLL_BURST_MIN, POLL_BURST_MAX};
    zeros = '{SCD0_MIN, SCD0_MAX};
    ones = '{SCD1_MIN, SCD1_MAX};
    $display("[tb] SCD1 and SCD2 received at the limits of tBurst and tRepeat");
    for (int c = 0; c < 8; c++) begin
      real burst;
      real zero;
      real one;
      burst = bursts[c/4];
      zero = zeros[(c/2)%2];
      one = ones[c%2];

      ltssm_lfps_tx <= CODE_SCD1;
      partner_scd(4'b0010, 4, burst, zero, one);
      if (!lfps_scd1_rx || lfps_scd2_rx) fail($sformatf("case %0d: SCD1 not recognized", c));
      if (lfps_scd_rx_count != 5'd4) begin
        fail($sformatf("case %0d: %0d consecutive SCD1 counted, 4 sent", c, lfps_scd_rx_count));
      end
      if (lfps_poll_sent_after_rx == 5'd0) fail($sformatf("case %0d: no SCD sent after rx", c));

      ltssm_lfps_tx <= CODE_SCD2;
      partner_scd(4'b1101, 3, burst, zero, one);
      if (!lfps_scd2_rx) fail($sformatf("case %0d: SCD2 not recognized", c));
      if (lfps_scd_rx_count != 5'd3) begin
        fail($sformatf("case %0d: %0d consecutive SCD2 counted, 3 sent", c, lfps_scd_rx_count));
      end

      // An SCD1 does not count while SCD2 is sent
      partner_scd(4'b0010, 2, burst, zero, one);
      if (lfps_scd_rx_count != 5'd0) fail($sformatf("case %0d: SCD1 counted as SCD2", c));

      ltssm_lfps_tx <= 3'd0;
      cycles(4);
      if (lfps_scd1_rx || lfps_scd2_rx) fail("SCD flags not cleared");
      $display("[tb] case %0d: tBurst %0.0f ns, 0 at %0.0f ns, 1 at %0.0f ns", c, burst, zero, one);
    end

    // Plain Polling.LFPS falls in the guard band
    ltssm_lfps_tx <= CODE_SCD1;
    partner_polling(12, 1000.0, 10000.0);
    if (lfps_scd1_rx || lfps_scd2_rx || lfps_scd_rx_count != 5'd0) begin
      fail("Polling.LFPS taken for an SCD");
    end
    if (lfps_poll_rx_count < 5'd10) fail("Polling.LFPS not counted during SCD1");
    ltssm_lfps_tx <= 3'd0;
  endtask

  // The partner sends two SCDs and stops by the same rule as the device, with a closing
  // burst, 31 us of idle and then SCD2 or LBPM. The device must leave at the end of the
  // second SCD that it started after the partner's first SCD was received.
  task automatic test_scd_exit();
    logic [4:0] states[2];
    logic [2:0] codes[2];
    logic [3:0] patterns[2];
    states = '{LT_POLLING_LFPS, LT_POLLING_LFPSPLUS};
    codes = '{CODE_SCD1, CODE_SCD2};
    patterns = '{4'b0010, 4'b1101};
    $display("[tb] SCD1 and SCD2 exit when the partner stops after its own two SCDs");
    for (int phase = 0; phase < 2; phase++) begin
      real received;
      real starts[$];
      real exit_at;
      real want_at;
      int  after;
      ltssm_lfps_tx <= 3'd0;
      cycles(4);
      ltssm_state <= states[phase];
      ltssm_lfps_tx <= codes[phase];
      received = -1.0;
      exit_at = -1.0;
      want_at = -1.0;
      after = 0;
      fork
        begin
          // Partner: two SCDs 5 us after an SCD of the device ends, then the next signal
          @(posedge clk iff lfps_poll_burst_end);
          wait_ns(5000.0);
          for (int s = 0; s < 2; s++) begin
            for (int b = 0; b < 4; b++) begin
              if (s == 1 && b == 0) received = now_ns();
              partner_burst(1000.0);
              wait_ns((patterns[phase][b] ? 12500.0 : 7500.0) - 1000.0);
            end
          end
          partner_burst(1000.0);
          wait_ns(31000.0);
          if (phase == 0) begin
            partner_scd(4'b1101, 4, 1000.0, 7500.0, 12500.0);
          end else begin
            for (int m = 0; m < 8; m++) begin
              partner_delimiter(2200.0);
              partner_byte(8'h04, 8, 2200.0, 640.0, 1570.0);
            end
          end
        end
        begin
          // Device: each SCD starts where the one before it ends
          for (int k = 0; k < 8; k++) begin
            @(posedge clk iff lfps_poll_burst_end);
            if (received >= 0.0 && starts.size() > 0 && starts[starts.size()-1] > received) begin
              after++;
            end
            if (after >= 2 && want_at < 0.0) want_at = now_ns();
            if (ssp_scd_pair_done && exit_at < 0.0) exit_at = now_ns();
            starts.push_back(now_ns());
          end
        end
      join
      if (want_at < 0.0) begin
        fail($sformatf("phase %0d: the device never sent two SCDs after the partner's", phase));
      end else if (exit_at != want_at) begin
        fail($sformatf("phase %0d: exit at %0.1f ns, due at the SCD end at %0.1f ns", phase,
                       exit_at, want_at));
      end
      $display("[tb] phase %0d: partner SCD received at %0.1f ns, exit due %0.1f ns, taken %0.1f ns",
               phase, received, want_at, exit_at);
    end
    ltssm_lfps_tx <= 3'd0;
    ltssm_state <= LT_SS_DISABLED;
    cycles(4);
  endtask

  task automatic test_lbpm_tx();
    logic [7:0] values[4];
    values = '{8'h04, 8'h01, 8'ha5, 8'h5a};
    $display("[tb] LBPM transmit, decoded by the limits of USB 3.2");
    foreach (values[v]) begin
      int   symbols[$];
      int   messages;
      int   bit_count;
      logic [7:0] value;
      clear_records();
      ltssm_lbpm_tx <= values[v];
      ltssm_lfps_tx <= CODE_LBPM;
      @(posedge clk iff lfps_lbpm_sent == 4'd3);
      ltssm_lfps_tx <= 3'd0;
      wait_ns(10.0e3);
      foreach (tx_bursts[i]) begin
        symbols.push_back(lbpm_symbol(tx_bursts[i].stop - tx_bursts[i].start));
        if (symbols[i] < 0) begin
          fail($sformatf("burst of %0.1f ns is no LBPM symbol", tx_bursts[i].stop -
                                                                 tx_bursts[i].start));
        end
        if (i > 0) begin
          real period;
          period = tx_bursts[i].start - tx_bursts[i-1].start;
          if (symbols[i-1] == 2) check_range("delimiter period", period, 2 * PWM_MIN, 2 * PWM_MAX);
          else check_range("tPWM", period, PWM_MIN, PWM_MAX);
        end
      end
      if (symbols.size() == 0 || symbols[0] != 2) fail("LBPM does not start with a delimiter");
      messages = 0;
      bit_count = 0;
      value = 8'd0;
      for (int i = 1; i < symbols.size(); i++) begin
        if (symbols[i] == 2) begin
          if (bit_count != 8) fail($sformatf("LBPM of %0d bits", bit_count));
          else if (value != values[v]) fail($sformatf("LBPM %02x sent, %02x expected", value,
                                                       values[v]));
          messages++;
          bit_count = 0;
        end else if (symbols[i] >= 0) begin
          value[bit_count%8] = symbols[i][0];
          bit_count++;
        end
      end
      if (bit_count != 0) fail("bits after the last delimiter");
      if (messages != 3) fail($sformatf("%0d LBPMs on the line, lfps_lbpm_sent said 3", messages));
      $display("[tb] LBPM %02x: %0d bursts, %0d messages", values[v], symbols.size(), messages);
    end
  endtask

  task automatic test_lbpm_rx();
    real pwms[2];
    real zeros[4];
    real ones[4];
    logic [7:0] sent[$];
    pwms = '{PWM_MIN, PWM_MAX};
    zeros = '{LFPS0_MIN, LFPS0_MAX, 450.0, 850.0};
    ones = '{LFPS1_MIN, LFPS1_MAX, 1280.0, 1850.0};
    $display("[tb] LBPM receive at the eight PWM combinations and the receive limits");
    for (int c = 0; c < 10; c++) begin
      real pwm;
      real zero;
      real one;
      if (c < 8) begin
        pwm = pwms[c/4];
        zero = zeros[(c/2)%2];
        one = ones[c%2];
      end else begin
        pwm = pwms[c-8];
        zero = zeros[c-6];
        one = ones[c-6];
      end
      clear_records();
      sent.delete();
      partner_delimiter(pwm);
      for (int m = 0; m < 3; m++) begin
        sent.push_back($urandom);
        partner_byte(sent[m], 8, pwm, zero, one);
        partner_delimiter(pwm);
      end
      cycles(4);
      if (rx_bytes.size() != 3) begin
        fail($sformatf("case %0d: %0d LBPMs received, 3 sent", c, rx_bytes.size()));
      end else begin
        foreach (sent[m]) begin
          if (rx_bytes[m] != sent[m]) begin
            fail($sformatf("case %0d: LBPM %02x received, %02x sent", c, rx_bytes[m], sent[m]));
          end
        end
      end
      wait_ns(10.0e3);
      $display("[tb] case %0d: tPWM %0.0f, tLFPS-0 %0.0f, tLFPS-1 %0.0f ns", c, pwm, zero, one);
    end

    // Seven or nine bits, and Polling.LFPS, make no LBPM
    clear_records();
    partner_delimiter(2200.0);
    partner_byte(8'h3c, 7, 2200.0, 640.0, 1570.0);
    partner_delimiter(2200.0);
    partner_byte(8'h3c, 9, 2200.0, 640.0, 1570.0);
    partner_delimiter(2200.0);
    wait_ns(10.0e3);
    partner_polling(6, 1000.0, 10000.0);
    partner_polling(6, 700.0, 6000.0);
    if (rx_bytes.size() != 0) fail($sformatf("%0d LBPMs taken from malformed input", rx_bytes.size()));
  endtask

  task automatic test_lbpm_rx_gap();
    logic [7:0] value = 8'hA5;
    $display("[tb] LBPM receive: a long gap inside a byte drops the message");
    clear_records();
    partner_delimiter(2200.0);
    partner_byte(8'h3c, 4, 2200.0, 640.0, 1570.0);
    wait_ns(4000.0);
    partner_byte(8'h03, 4, 2200.0, 640.0, 1570.0);
    partner_delimiter(2200.0);
    partner_byte(value, 8, 2200.0, 640.0, 1570.0);
    partner_delimiter(2200.0);
    cycles(4);
    if (rx_bytes.size() != 1 || rx_bytes[0] != value)
      fail($sformatf("%0d LBPMs received after a gap of 4 us inside a byte, expected only %02x",
                     rx_bytes.size(), value));
    else $display("[tb] the message cut by the gap was dropped, the next one received");
  endtask

  task automatic test_ping();
    real lengths[4];
    lengths = '{40.0, 100.0, 160.0, 200.0};
    $display("[tb] Ping.LFPS sent and received, and exit detection");
    clear_records();
    for (int i = 0; i < 3; i++) begin
      @(posedge clk);
      tb_lp_code <= 2'd3;
      @(posedge clk);
      tb_lp_code <= 2'd0;
      cycles(3);
      if (!lfps_tx_busy) fail("lfps_tx_busy low during Ping.LFPS");
      wait_ns(2000.0);
    end
    if (tx_bursts.size() != 3) fail($sformatf("%0d Ping.LFPS sent, 3 requested", tx_bursts.size()));
    foreach (tx_bursts[i]) begin
      check_range("Ping.LFPS tBurst", tx_bursts[i].stop - tx_bursts[i].start, PING_MIN, PING_MAX);
    end

    // Short bursts are pings and never an exit
    clear_records();
    foreach (lengths[i]) begin
      partner_burst(lengths[i]);
      wait_ns(1000.0);
      if (ping_times.size() != i + 1) fail($sformatf("Ping.LFPS of %0.0f ns missed", lengths[i]));
    end
    if (recovery_times.size() != 0) fail("recovery without low-power state");

    // Exit or wake LFPS: reported 300 to 400 ns after it starts, even when it has ended,
    // and cleared 15 ticks after its start at the latest
    foreach (lengths[i]) begin
      real start;
      real detect;
      real length;
      length = EXIT_DETECT + 300.0 * i;
      detect = -1.0;
      start = now_ns();
      phy_rx_lfps <= 1'b1;
      fork
        begin
          @(posedge lfps_rx_exit);
          detect = now_ns();
        end
        begin
          wait_ns(length);
          phy_rx_lfps <= 1'b0;
          wait_ns(1000.0);
        end
      join_any
      disable fork;
      if (now_ns() - start < length) wait_ns(length - (now_ns() - start));
      phy_rx_lfps <= 1'b0;
      if (detect < start) fail($sformatf("LFPS of %0.0f ns not detected as exit", length));
      else check_range("exit detection time", detect - start, ANSWER_MIN, 400.0);
      cycles(10);
      if (now_ns() - start < 560.0) wait_ns(560.0 - (now_ns() - start));
      if (lfps_rx_exit) fail("lfps_rx_exit held after the LFPS");
    end
    if (ping_times.size() != 4) fail("exit LFPS taken for Ping.LFPS");

    // Exit and wake codes hold the LFPS
    clear_records();
    tb_lp_code <= 2'd1;
    wait_ns(5000.0);
    tb_lp_code <= 2'd2;
    wait_ns(5000.0);
    tb_lp_code <= 2'd0;
    cycles(4);
    if (tx_bursts.size() != 1) fail("exit and wake LFPS not one burst");
    else check_range("exit and wake LFPS", tx_bursts[0].stop - tx_bursts[0].start, 9990.0, 10030.0);
  endtask

  task automatic test_warm_reset();
    int pulses;
    $display("[tb] warm reset against the longest U3 wake");
    pulses = 0;
    fork
      forever begin
        @(posedge clk iff lfps_warm_reset);
        pulses++;
      end
      begin
        partner_burst(scaled(U3_BURST_MAX));
        wait_ns(10.0e3);
        if (pulses != 0) fail("U3 wake LFPS taken for warm reset");
        partner_burst(scaled(WARM_RESET_MIN));
        cycles(4);
        if (pulses != 1) fail($sformatf("%0d warm reset pulses for one tReset", pulses));
        if (lfps_warm_reset_active) fail("warm reset still active after the LFPS");
      end
    join_any
    disable fork;
  endtask

  task automatic test_small_build();
    $display("[tb] small build: SCD and LBPM codes send nothing");
    clear_records();
    ltssm_lfps_tx <= CODE_SCD1;
    wait_ns(40.0e3);
    ltssm_lfps_tx <= CODE_SCD2;
    wait_ns(40.0e3);
    ltssm_lfps_tx <= CODE_LBPM;
    wait_ns(40.0e3);
    ltssm_lfps_tx <= 3'd0;
    if (tx_bursts.size() != 0) fail("small build sent SCD or LBPM");
    partner_delimiter(2200.0);
    partner_byte(8'h04, 8, 2200.0, 640.0, 1570.0);
    partner_delimiter(2200.0);
    ltssm_lfps_tx <= CODE_SCD1;
    partner_scd(4'b0010, 3, 1000.0, 7500.0, 12500.0);
    if (rx_bytes.size() != 0 || lfps_scd1_rx || lfps_scd_rx_count != 5'd0) begin
      fail("small build decoded SCD or LBPM");
    end
    ltssm_lfps_tx <= 3'd0;
    test_poll_tx();
  endtask

  function automatic real random_in(real low, real high);
    return low + (high - low) * ($urandom_range(0, 1000) / 1000.0);
  endfunction

  // Random durations anywhere inside the receive limits
  task automatic test_rx_random();
    logic [7:0] sent[$];
    int pings;
    $display("[tb] random LBPM, SCD, Ping.LFPS and exit durations inside the limits");
    clear_records();
    for (int m = 0; m < 20; m++) begin
      real pwm;
      pwm = random_in(PWM_MIN, PWM_MAX);
      partner_burst(random_in(PWM_MIN, PWM_MAX));
      wait_ns(random_in(PWM_MIN, PWM_MAX));
      sent.push_back($urandom);
      for (int b = 0; b < 8; b++) begin
        real length;
        length = sent[m][b] ? random_in(1280.0, 1850.0) : random_in(450.0, 850.0);
        partner_burst(length);
        wait_ns(random_in(PWM_MIN, PWM_MAX) - length);
      end
      partner_burst(random_in(PWM_MIN, PWM_MAX));
      wait_ns(random_in(PWM_MIN, PWM_MAX) + (($urandom_range(0, 3) == 0) ? 20.0e3 : 0.0));
    end
    cycles(4);
    if (rx_bytes.size() != 20) fail($sformatf("%0d of 20 random LBPMs received", rx_bytes.size()));
    foreach (rx_bytes[m]) begin
      if (m < sent.size() && rx_bytes[m] != sent[m]) fail($sformatf("LBPM %0d corrupted", m));
    end
    $display("[tb] %0d random LBPMs received", rx_bytes.size());

    // SCD1 with every burst and repeat drawn anew
    ltssm_lfps_tx <= CODE_SCD1;
    wait_ns(40.0e3);
    for (int n = 0; n < 6; n++) begin
      for (int b = 0; b < 4; b++) begin
        real burst;
        burst = random_in(POLL_BURST_MIN, POLL_BURST_MAX);
        partner_burst(burst);
        wait_ns(((b == 1) ? random_in(SCD1_MIN, SCD1_MAX) : random_in(SCD0_MIN, SCD0_MAX)) - burst);
      end
    end
    partner_burst(random_in(POLL_BURST_MIN, POLL_BURST_MAX));
    cycles(4);
    if (lfps_scd_rx_count != 5'd6) begin
      fail($sformatf("%0d of 6 random SCD1 counted", lfps_scd_rx_count));
    end
    ltssm_lfps_tx <= 3'd0;
    wait_ns(30.0e3);

    // Ping.LFPS and exit LFPS
    clear_records();
    pings = 0;
    for (int i = 0; i < 40; i++) begin
      bit is_ping;
      is_ping = $urandom_range(0, 1);
      if (is_ping) pings++;
      partner_burst(is_ping ? random_in(PING_MIN, 200.0) : random_in(360.0, 3000.0));
      wait_ns(random_in(500.0, 3000.0));
    end
    if (ping_times.size() != pings) begin
      fail($sformatf("%0d pings classified, %0d sent", ping_times.size(), pings));
    end
    $display("[tb] %0d random pings among 40 bursts", pings);
  endtask

  //--------------------------------------------------------------------
  // Low-power state tests
  //--------------------------------------------------------------------

  // Follow the outcomes as the LTSSM does
  always @(posedge clk) begin
    if (use_lp) begin
      if (lp_exit_recovery) ltssm_state <= LT_RECOVERY_ACTIVE;
      if (lp_exit_inactive) ltssm_state <= LT_SS_INACTIVE;
      if (lp_u1_to_u2) ltssm_state <= LT_U2;
    end
  end

  task automatic enter(logic [4:0] state);
    use_lp <= 1'b1;
    ltssm_state <= LT_U0;
    cycles(3);
    clear_records();
    ltssm_state <= state;
    cycles(1);
  endtask

  function automatic real burst_max(logic [4:0] state);
    return (state == LT_U3) ? U3_BURST_MAX : U2_BURST_MAX;
  endfunction

  // The partner starts the exit and stops after seeing the response for 300 + 600 ns,
  // or holds its LFPS for hold_ns
  task automatic partner_exit(logic [4:0] state, real hold_ns);
    real start;
    real seen;
    real response;
    real response_max;
    real duration_min;
    real duration_max;
    enter(state);
    start = now_ns();
    seen = -1.0;
    phy_rx_lfps <= 1'b1;
    fork
      begin
        @(posedge phy_tx_lfps);
        seen = now_ns();
        wait_ns(EXIT_DETECT + EXIT_AFTER_RX);
      end
      wait_ns(2.0 * burst_max(state));
    join_any
    disable fork;
    if (hold_ns > now_ns() - start) wait_ns(hold_ns - (now_ns() - start));
    phy_rx_lfps <= 1'b0;
    wait_ns((state == LT_U1) ? 5000.0 : 200.0e3);
    if (seen < 0.0) begin
      fail("no response to the partner's exit");
      return;
    end
    response = seen - start;
    response_max = (state == LT_U1) ? U1_RESPONSE_START_MAX : burst_max(state);
    check_range("response start", response, ANSWER_MIN, response_max);
    duration_min = (state == LT_U1) ? U1_BURST_MIN : U2_BURST_MIN;
    duration_max = (state == LT_U1) ? U1_RESPONSE_MAX : burst_max(state);
    if (tx_bursts.size() != 1) begin
      fail($sformatf("%0d responses", tx_bursts.size()));
      return;
    end
    check_range("response LFPS", tx_bursts[0].stop - tx_bursts[0].start, duration_min, duration_max);
    if (recovery_times.size() != 1) fail("recovery not signalled once");
    else check_range("Recovery after the LFPS", recovery_times[0] - tx_bursts[0].stop, -20.0, 20.0);
    if (inactive_times.size() != 0) fail("handshake reported as failed");
    $display("[tb] %s exit by the partner held %0.0f ns: response after %0.0f ns for %0.0f ns",
             state == LT_U1 ? "U1" : (state == LT_U2 ? "U2" : "U3"), hold_ns, response,
             tx_bursts[0].stop - tx_bursts[0].start);
  endtask

  // The port starts the exit and the partner answers after delay_ns for length_ns
  task automatic port_exit(logic [4:0] state, real delay_ns, real length_ns);
    real start;
    real stop;
    real answer;
    real minimum;
    enter(state);
    if (state == LT_U3) begin
      @(posedge clk);
      brg_req_valid <= 1'b1;
      brg_req_code <= 2'd3;
      @(posedge clk);
      brg_req_valid <= 1'b0;
    end else begin
      lth_valid <= 1'b1;
    end
    @(posedge phy_tx_lfps);
    start = now_ns();
    wait_ns(delay_ns);
    answer = now_ns();
    partner_burst(length_ns);
    wait_ns((state == LT_U1) ? 5000.0 : 200.0e3);
    lth_valid <= 1'b0;
    if (tx_bursts.size() != 1) begin
      fail($sformatf("%0d exit bursts", tx_bursts.size()));
      return;
    end
    stop = tx_bursts[0].stop;
    minimum = (state == LT_U1) ? U1_BURST_MIN : U2_BURST_MIN;
    check_range("exit LFPS", stop - start, minimum, burst_max(state));
    // The port must validate 300 ns and send 600 ns more, and then go to Recovery promptly,
    // which this testbench takes as within 150 ns or by 1.25 times its own minimum LFPS
    check_range("exit LFPS after the partner's", stop - answer, EXIT_DETECT + EXIT_AFTER_RX,
                (start + 1.25 * minimum > answer + EXIT_DETECT + EXIT_AFTER_RX + 150.0) ?
                start + 1.25 * minimum - answer : EXIT_DETECT + EXIT_AFTER_RX + 150.0);
    if (recovery_times.size() != 1) fail("recovery not signalled once");
    else check_range("Recovery after the LFPS", recovery_times[0] - stop, -20.0, 20.0);
    if (inactive_times.size() != 0) fail("handshake reported as failed");
    $display("[tb] %s exit by the port, answer after %0.0f ns for %0.0f ns: LFPS %0.0f ns",
             state == LT_U1 ? "U1" : (state == LT_U2 ? "U2" : "U3"), delay_ns, length_ns,
             stop - start);
  endtask

  // The partner sends one LFPS of a fixed length, as the TD7.23 to TD7.25 stimulus does,
  // offset_ns after a tick when it is not negative
  task automatic partner_exit_fixed(logic [4:0] state, real length_ns, real offset_ns);
    real start;
    real response;
    real burst;
    real duration_min;
    real duration_max;
    enter(state);
    if (offset_ns >= 0.0) begin
      @(posedge clk iff tb_tick);
      wait_ns(offset_ns);
    end
    start = now_ns();
    partner_burst(length_ns);
    wait_ns((state == LT_U1) ? 5000.0 : 2.0 * burst_max(state));
    if (tx_bursts.size() != 1) begin
      fail($sformatf("%0d responses to an LFPS of %0.0f ns", tx_bursts.size(), length_ns));
      return;
    end
    response = tx_bursts[0].start - start;
    burst = tx_bursts[0].stop - tx_bursts[0].start;
    check_range("response start", response, ANSWER_MIN,
                (state == LT_U1) ? U1_RESPONSE_START_MAX : burst_max(state));
    duration_min = (state == LT_U1) ? U1_BURST_MIN : U2_BURST_MIN;
    duration_max = (state == LT_U1) ? U1_RESPONSE_MAX : burst_max(state);
    check_range("response LFPS", burst, duration_min, duration_max);
    if (recovery_times.size() != 1) fail("recovery not signalled once");
    else check_range("Recovery after the LFPS", recovery_times[0] - tx_bursts[0].stop, -20.0, 20.0);
    if (inactive_times.size() != 0) fail("handshake reported as failed");
    $display("[tb] %s partner LFPS %0.0f ns: response from %0.1f to %0.1f ns, %0.1f ns long, Recovery at %0.1f ns",
             state == LT_U1 ? "U1" : (state == LT_U2 ? "U2" : "U3"), length_ns, response,
             response + burst, burst, recovery_times[0] - start);
  endtask

  task automatic test_exit_responder();
    $display("[tb] partner LFPS of 300 ns and 2 us, the port answering");
    for (int i = 0; i < 4; i++) begin
      partner_exit_fixed(LT_U1, EXIT_DETECT, -1.0);
      partner_exit_fixed(LT_U1, 2000.0, -1.0);
    end
    partner_exit_fixed(LT_U2, EXIT_DETECT, -1.0);
    partner_exit_fixed(LT_U3, EXIT_DETECT, -1.0);
  endtask

  // The partner's LFPS starts in 2 ns steps across two ticks, with phy_rx_lfps at once,
  // and the answer must start 300 ns to 2 us (U1), 2 ms (U2) or 10 ms (U3) after it
  task automatic test_exit_answer();
    $display("[tb] answer to the partner's exit LFPS started at every 2 ns of the tick");
    for (int step = 0; step < 32; step++) begin
      partner_exit_fixed(LT_U1, (step % 2 == 0) ? EXIT_DETECT : 2000.0, 2.0 * step);
    end
    for (int step = 0; step < 32; step += 5) begin
      partner_exit_fixed(LT_U2, EXIT_DETECT, 2.0 * step);
      partner_exit_fixed(LT_U3, 2000.0, 2.0 * step + 1.0);
    end
  endtask

  // Compliance pattern CP4: LFPS without a break for as long as the code stands
  task automatic test_compliance_lfps();
    real start;
    real length;
    $display("[tb] CP4 continuous LFPS");
    for (int i = 0; i < 2; i++) begin
      length = (i == 0) ? 50.0e3 : 3.0e3;
      clear_records();
      cycles(4);
      @(posedge clk);
      ltssm_lfps_tx <= 3'd5;
      start = now_ns();
      cycles(3);
      if (!phy_tx_lfps) fail("CP4 LFPS not started");
      fork
        begin
          @(negedge phy_tx_lfps);
          fail("CP4 LFPS broke off");
        end
        wait_ns(length);
      join_any
      disable fork;
      @(posedge clk);
      ltssm_lfps_tx <= 3'd0;
      cycles(3);
      if (phy_tx_lfps) fail("CP4 LFPS still on after the code cleared");
      if (tx_bursts.size() != 1) fail($sformatf("%0d bursts for one CP4", tx_bursts.size()));
      else check_range("CP4 LFPS", tx_bursts[0].stop - tx_bursts[0].start, length, length + 20.0);
      if (lfps_poll_sent != 5'd0 || lfps_poll_burst_end) fail("CP4 counted as Polling.LFPS");
    end
  endtask

  task automatic test_exit_partner();
    $display("[tb] exit started by the partner, shortest and longest LFPS");
    partner_exit(LT_U1, 0.0);
    partner_exit(LT_U1, U2_BURST_MAX);
    partner_exit(LT_U2, 0.0);
    partner_exit(LT_U2, U2_BURST_MAX);
    partner_exit(LT_U3, 0.0);
  endtask

  // Software asks for Recovery in U1 or U2, which starts the exit, and not in U3
  task automatic software_exit(logic [4:0] state);
    enter(state);
    wait_ns(2000.0);
    @(posedge clk);
    brg_req_valid <= 1'b1;
    brg_req_code <= 2'd0;
    @(posedge clk);
    brg_req_valid <= 1'b0;
    wait_ns(20.0e3);
    if (state == LT_U3) begin
      if (tx_bursts.size() != 0 || phy_tx_lfps) fail("a Recovery request woke U3");
      return;
    end
    if (tx_bursts.size() != 0 || !phy_tx_lfps) fail("a Recovery request did not start the exit");
    partner_burst(state == LT_U1 ? U1_BURST_MIN : U2_BURST_MIN);
    wait_ns(200.0e3);
    if (recovery_times.size() != 1) fail("exit on a Recovery request did not end in Recovery");
  endtask

  task automatic test_exit_port();
    $display("[tb] exit started by the port, earliest and latest answer");
    software_exit(LT_U1);
    software_exit(LT_U2);
    software_exit(LT_U3);
    port_exit(LT_U1, EXIT_DETECT, U1_BURST_MIN);
    // Sweep the phase of the answer against the timebase tick
    for (int i = 0; i < 8; i++) port_exit(LT_U1, EXIT_DETECT + 4.0 * i + real'($urandom_range(0, 3)),
                                          U1_BURST_MIN);
    port_exit(LT_U1, EXIT_DETECT, U1_RESPONSE_MAX);
    port_exit(LT_U1, 0.95 * NO_RESPONSE_U12, U1_BURST_MIN);
    port_exit(LT_U2, EXIT_DETECT, U2_BURST_MIN);
    port_exit(LT_U2, 0.95 * NO_RESPONSE_U12 - U2_BURST_MIN, U2_BURST_MIN);
    port_exit(LT_U3, EXIT_DETECT, U2_BURST_MIN);
  endtask

  task automatic test_exit_concurrent();
    real start;
    $display("[tb] both ports start the U1 exit at once");
    enter(LT_U1);
    start = now_ns();
    lth_valid <= 1'b1;
    phy_rx_lfps <= 1'b1;
    @(posedge clk iff lp_exit_recovery);
    wait_ns(EXIT_AFTER_RX);
    phy_rx_lfps <= 1'b0;
    lth_valid <= 1'b0;
    wait_ns(2000.0);
    if (tx_bursts.size() != 1) fail("no single exit burst");
    else check_range("concurrent exit LFPS", tx_bursts[0].stop - tx_bursts[0].start, U1_BURST_MIN,
                     U1_RESPONSE_MAX);
    if (recovery_times.size() != 1) fail("recovery not signalled once");
  endtask

  task automatic test_exit_timeout();
    $display("[tb] U1 and U2 exit with no answer");
    for (int i = 0; i < 2; i++) begin
      enter(i == 0 ? LT_U1 : LT_U2);
      lth_valid <= 1'b1;
      @(posedge phy_tx_lfps);
      @(negedge phy_tx_lfps);
      lth_valid <= 1'b0;
      cycles(4);
      if (tx_bursts.size() != 1) fail("exit LFPS not sent");
      else check_range("no-response timeout", tx_bursts[0].stop - tx_bursts[0].start,
                       scaled_floor(NO_RESPONSE_U12), scaled_floor(NO_RESPONSE_U12) + 100.0);
      if (inactive_times.size() != 1) fail("eSS.Inactive not signalled");
      if (recovery_times.size() != 0) fail("recovery after a failed handshake");
      if (ltssm_state != LT_SS_INACTIVE) fail("the state did not follow lp_exit_inactive");
    end
  endtask

  task automatic test_u3_retry();
    real first_stop;
    $display("[tb] U3 wake retried after the handshake timeout");
    enter(LT_U3);

    // A header never wakes U3
    lth_valid <= 1'b1;
    wait_ns(50.0e3);
    if (tx_bursts.size() != 0) fail("a header woke U3");
    lth_valid <= 1'b0;

    @(posedge clk);
    brg_req_valid <= 1'b1;
    brg_req_code <= 2'd3;
    @(posedge clk);
    brg_req_valid <= 1'b0;
    @(negedge phy_tx_lfps);
    cycles(1);
    first_stop = tx_bursts[0].stop;
    check_range("U3 wake without answer", tx_bursts[0].stop - tx_bursts[0].start,
                scaled_floor(NO_RESPONSE_U3), scaled_floor(NO_RESPONSE_U3) + 100.0);
    if (inactive_times.size() != 0) fail("eSS.Inactive from U3");
    @(posedge phy_tx_lfps);
    check_range("U3 wake retry delay", now_ns() - first_stop, scaled(U3_RETRY) - 100.0,
                scaled(U3_RETRY) + 100.0);
    wait_ns(EXIT_DETECT);
    partner_burst(U2_BURST_MIN);
    wait_ns(200.0e3);
    if (recovery_times.size() != 1) fail("second wake did not succeed");
    if (tx_bursts.size() != 2) fail($sformatf("%0d wake bursts, 2 expected", tx_bursts.size()));
  endtask

  task automatic test_u2_timer();
    $display("[tb] U2 inactivity timer");
    for (int value = 1; value <= 2; value++) begin
      real start;
      u2_timeout <= value[7:0];
      cycles(4);
      enter(LT_U1);
      start = now_ns();
      wait_ns(value * U2_UNIT + 2000.0);
      if (u2_times.size() != 1) begin
        fail($sformatf("timeout %0d: %0d U1 to U2 pulses", value, u2_times.size()));
      end else begin
        check_range("U2 inactivity timeout", u2_times[0] - start, value * U2_UNIT - 40.0,
                    value * U2_UNIT + 20.0);
      end
      if (ltssm_state != LT_U2) fail("not in U2");
      wait_ns(3.0 * U2_UNIT);
      if (u2_times.size() != 1) fail("U2 timer fired again in U2");
    end
    for (int i = 0; i < 2; i++) begin
      u2_timeout <= (i == 0) ? 8'd0 : 8'hff;
      cycles(4);
      enter(LT_U1);
      wait_ns(4.0 * U2_UNIT);
      if (u2_times.size() != 0) fail($sformatf("U2 timer fired with value %02x", u2_timeout));
    end
    u2_timeout <= 8'd0;
  endtask

  task automatic test_u1_ping();
    $display("[tb] Ping.LFPS in U1 only, and received pings start no exit");
    enter(LT_U1);
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          wait_ns(scaled(PING_REPEAT_MIN) / 4.0);
          partner_burst(100.0);
        end
      end
      wait_ns(3.5 * scaled(PING_REPEAT_MAX));
    join
    if (tx_bursts.size() < 3) fail($sformatf("%0d Ping.LFPS in U1", tx_bursts.size()));
    foreach (tx_bursts[i]) begin
      check_range("Ping.LFPS tBurst", tx_bursts[i].stop - tx_bursts[i].start, PING_MIN, PING_MAX);
      if (i > 0) begin
        check_range("Ping.LFPS tRepeat", tx_bursts[i].start - tx_bursts[i-1].start,
                    scaled(PING_REPEAT_MIN), scaled(PING_REPEAT_MAX));
      end
    end
    if (recovery_times.size() != 0) fail("a received Ping.LFPS started an exit");
    if (ping_times.size() != 6) fail("received Ping.LFPS not classified");
    enter(LT_U2);
    wait_ns(1.5 * scaled(PING_REPEAT_MAX));
    if (tx_bursts.size() != 0) fail("Ping.LFPS in U2");
    enter(LT_U3);
    wait_ns(1.5 * scaled(PING_REPEAT_MAX));
    if (tx_bursts.size() != 0) fail("Ping.LFPS in U3");
  endtask

  // Receive windows at the USB 3.2 limits moved by 50 ns of envelope delay
  localparam real ENV_DELAY = 50.0;

  task automatic test_rx_windows();
    real bursts[2];
    real repeats[2];
    real zeros[2];
    real ones[2];
    real delims[2];
    real pings[2];
    logic [7:0] sent[$];
    bursts = '{POLL_BURST_MIN - ENV_DELAY, POLL_BURST_MAX + ENV_DELAY};
    repeats = '{POLL_REPEAT_MIN - ENV_DELAY, POLL_REPEAT_MAX + ENV_DELAY};
    zeros = '{SCD0_MIN - ENV_DELAY, SCD0_MAX + ENV_DELAY};
    ones = '{SCD1_MIN - ENV_DELAY, SCD1_MAX + ENV_DELAY};
    delims = '{PWM_MIN - ENV_DELAY, PWM_MAX + ENV_DELAY};
    pings = '{PING_RX_MAX + ENV_DELAY, 20.0};

    // Polling.LFPS at each corner of tBurst and tRepeat
    for (int c = 0; c < 4; c++) begin
      ltssm_lfps_tx <= 3'd0;
      cycles(4);
      ltssm_lfps_tx <= CODE_POLL;
      wait_ns(100.0 + $urandom_range(0, 63));
      partner_polling(4, bursts[c/2], repeats[c%2]);
      if (lfps_poll_rx_count != 5'd4) begin
        fail($sformatf("Polling.LFPS of %0.0f ns every %0.0f ns: %0d counted, 4 sent", bursts[c/2],
                       repeats[c%2], lfps_poll_rx_count));
      end
      $display("[tb] Polling.LFPS of %0.0f ns every %0.0f ns: %0d counted", bursts[c/2],
               repeats[c%2], lfps_poll_rx_count);
    end
    ltssm_lfps_tx <= 3'd0;
    cycles(4);

    // SCD1 at the corners of the bit windows, Polling.LFPS between them
    if (GEN2_EN != 0) begin
      for (int c = 0; c < 8; c++) begin
        ltssm_lfps_tx <= CODE_SCD1;
        wait_ns(100.0 + $urandom_range(0, 63));
        partner_scd(4'b0010, 3, bursts[c/4], zeros[(c/2)%2], ones[c%2]);
        if (!lfps_scd1_rx || lfps_scd_rx_count != 5'd3) begin
          fail($sformatf("SCD1 with tBurst %0.0f, 0 at %0.0f, 1 at %0.0f ns: %0d counted, 3 sent",
                         bursts[c/4], zeros[(c/2)%2], ones[c%2], lfps_scd_rx_count));
        end
        $display("[tb] SCD1 with tBurst %0.0f, 0 at %0.0f, 1 at %0.0f ns: %0d counted",
                 bursts[c/4], zeros[(c/2)%2], ones[c%2], lfps_scd_rx_count);
        ltssm_lfps_tx <= 3'd0;
        cycles(4);
      end
      ltssm_lfps_tx <= CODE_SCD1;
      partner_polling(12, 1000.0, 10000.0);
      if (lfps_scd1_rx || lfps_scd2_rx || lfps_scd_rx_count != 5'd0) begin
        fail("tRepeat of 10 us taken for an SCD bit");
      end
      ltssm_lfps_tx <= 3'd0;
      cycles(4);

      // LBPM bits and delimiters at the corners of their windows
      for (int c = 0; c < 4; c++) begin
        real zero;
        real one;
        zero = (c % 2 == 0) ? LFPS0_MIN - ENV_DELAY : LFPS0_MAX + ENV_DELAY;
        one = (c % 2 == 0) ? LFPS1_MAX + ENV_DELAY : LFPS1_MIN - ENV_DELAY;
        clear_records();
        sent.delete();
        partner_delimiter(delims[c/2]);
        for (int m = 0; m < 3; m++) begin
          sent.push_back($urandom);
          partner_byte(sent[m], 8, 2200.0, zero, one);
          partner_delimiter(delims[c/2]);
        end
        cycles(4);
        if (rx_bytes.size() != 3) begin
          fail($sformatf("LBPM with delimiter %0.0f, bits %0.0f and %0.0f ns: %0d received, 3 sent",
                         delims[c/2], zero, one, rx_bytes.size()));
        end else begin
          foreach (sent[m]) begin
            if (rx_bytes[m] != sent[m]) fail($sformatf("LBPM %02x received, %02x sent", rx_bytes[m],
                                                       sent[m]));
          end
        end
        $display("[tb] LBPM with delimiter %0.0f, bits %0.0f and %0.0f ns: %0d received",
                 delims[c/2], zero, one, rx_bytes.size());
        wait_ns(10.0e3);
      end

      // A burst between the bit windows is neither bit
      clear_records();
      partner_delimiter(2200.0);
      partner_byte(8'h00, 3, 2200.0, 640.0, 1570.0);
      partner_burst(1050.0);
      wait_ns(1150.0);
      partner_byte(8'h00, 4, 2200.0, 640.0, 1570.0);
      partner_delimiter(2200.0);
      cycles(4);
      if (rx_bytes.size() != 0) fail("burst of 1050 ns taken for an LBPM bit");
      wait_ns(10.0e3);
    end

    // Ping.LFPS at the longest and a short envelope, and the shortest exit
    for (int i = 0; i < 8; i++) begin
      bit exit_seen;
      exit_seen = 1'b0;
      clear_records();
      wait_ns(500.0 + $urandom_range(0, 63));
      fork
        partner_burst(pings[i%2]);
        begin
          @(posedge lfps_rx_exit);
          exit_seen = 1'b1;
        end
      join_any
      wait_ns(600.0);
      disable fork;
      if (ping_times.size() != 1) fail($sformatf("Ping.LFPS of %0.0f ns missed", pings[i%2]));
      if (exit_seen) fail($sformatf("Ping.LFPS of %0.0f ns taken for an exit", pings[i%2]));
      $display("[tb] Ping.LFPS envelope of %0.0f ns: %0d received", pings[i%2], ping_times.size());
    end
    for (int i = 0; i < 4; i++) begin
      bit exit_seen;
      exit_seen = 1'b0;
      clear_records();
      wait_ns(500.0 + $urandom_range(0, 63));
      fork
        partner_burst(EXIT_DETECT);
        begin
          @(posedge lfps_rx_exit);
          exit_seen = 1'b1;
        end
      join_any
      wait_ns(600.0);
      disable fork;
      if (!exit_seen) fail("LFPS of 300 ns not detected as exit");
      if (ping_times.size() != 0) fail("LFPS of 300 ns taken for Ping.LFPS");
    end
  endtask

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    gen1 = $test$plusargs("GEN1");
    $display("[tb] test %s at %s, GEN2_EN %0d, TIMER_SCALE %0d", test_name, gen1 ? "Gen 1" : "Gen 2",
             GEN2_EN, TIMER_SCALE);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    case (test_name)
      "poll_tx": test_poll_tx();
      "scd_tx": test_scd_tx();
      "scd_rx": test_scd_rx();
      "scd_exit": test_scd_exit();
      "lbpm_tx": test_lbpm_tx();
      "lbpm_rx": test_lbpm_rx();
      "lbpm_rx_gap": test_lbpm_rx_gap();
      "ping": test_ping();
      "warm_reset": test_warm_reset();
      "small_build": test_small_build();
      "rx_random": test_rx_random();
      "rx_windows": test_rx_windows();
      "exit_partner": test_exit_partner();
      "exit_responder": test_exit_responder();
      "exit_answer": test_exit_answer();
      "compliance_lfps": test_compliance_lfps();
      "exit_port": test_exit_port();
      "exit_concurrent": test_exit_concurrent();
      "exit_timeout": test_exit_timeout();
      "u3_retry": test_u3_retry();
      "u2_timer": test_u2_timer();
      "u1_ping": test_u1_ping();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
