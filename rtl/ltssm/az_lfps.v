// LFPS engine

module az_lfps #(
    parameter integer GEN2_EN = 1,
    parameter integer TIMER_SCALE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire tb_tick,

    // LTSSM and low-power control
    input wire       ltssm_poll_lfps_en,
    input wire [2:0] ltssm_lfps_tx,
    input wire [7:0] ltssm_lbpm_tx,
    input wire [1:0] lp_lfps_tx,

    // Envelopes
    input  wire lfps_rx_env,
    output reg  phy_tx_lfps,

    // Polling.LFPS and SCD progress
    output reg        lfps_poll_burst_end,
    output reg  [4:0] lfps_poll_sent,
    output reg  [4:0] lfps_poll_sent_after_rx,
    output reg  [4:0] lfps_poll_rx_count,
    output wire       lfps_scd1_rx,
    output wire       lfps_scd2_rx,
    output wire [4:0] lfps_scd_rx_count,

    // LBPM
    output wire       lfps_lbpm_rx_valid,
    output wire [7:0] lfps_lbpm_rx,
    output wire [3:0] lfps_lbpm_sent,

    // Low-power signals
    output reg lfps_rx_exit,
    output reg lfps_rx_ping,
    output reg lfps_tx_busy,

    // Warm reset
    output reg lfps_warm_reset,
    output reg lfps_warm_reset_active
);

  // Shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "az_timers.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PHASE_W = 10;
  localparam integer REPEAT_W = 10;
  localparam [4:0] COUNT_MAX = 5'd31;

  // Training signal codes
  localparam [2:0] CODE_NONE = 3'd0;
  localparam [2:0] CODE_POLL = 3'd1;
  localparam [2:0] CODE_SCD1 = 3'd2;
  localparam [2:0] CODE_SCD2 = 3'd3;
  localparam [2:0] CODE_LBPM = 3'd4;
  localparam [2:0] CODE_CONTINUOUS = 3'd5;

  // Low-power signal codes
  localparam [1:0] LP_EXIT = 2'd1;
  localparam [1:0] LP_WAKE = 2'd2;
  localparam [1:0] LP_PING = 2'd3;

  // Burst generator classes
  localparam [1:0] GEN_NONE = 2'd0;
  localparam [1:0] GEN_POLL = 2'd1;
  localparam [1:0] GEN_SCD = 2'd2;

  localparam [PHASE_W-1:0] BURST_LAST = T_LFPS_POLL_BURST[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] POLL_REPEAT_LAST = T_LFPS_POLL_REPEAT[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] SCD0_REPEAT_LAST = T_SCD_REPEAT_0[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] SCD1_REPEAT_LAST = T_SCD_REPEAT_1[PHASE_W-1:0] - 1'b1;
  localparam [PHASE_W-1:0] SCD_END_LAST = T_SCD_END_IDLE[PHASE_W-1:0] - 1'b1;
  localparam integer PING_W = 3;
  localparam [PING_W-1:0] PING_LAST = T_PING_BURST[PING_W-1:0] - 1'b1;

  //--------------------------------------------------------------------
  // Signal selection
  //--------------------------------------------------------------------

  reg  [2:0] mode;
  reg  [2:0] mode_q;
  reg  [1:0] gen_class;
  reg  [1:0] gen_class_q;
  wire       mode_change;
  wire       counts_clear;
  wire       scd_mode;

  // The small build has no SCD or LBPM, so only Polling.LFPS and CP4 are honoured
  always @(*) begin
    if (ltssm_lfps_tx == CODE_CONTINUOUS) begin
      mode = CODE_CONTINUOUS;
    end else if (GEN2_EN != 0 && ltssm_lfps_tx != CODE_NONE && ltssm_lfps_tx <= CODE_LBPM) begin
      mode = ltssm_lfps_tx;
    end else if (ltssm_poll_lfps_en || ltssm_lfps_tx == CODE_POLL) begin
      mode = CODE_POLL;
    end else begin
      mode = CODE_NONE;
    end

    case (mode)
      CODE_POLL: gen_class = GEN_POLL;
      CODE_SCD1, CODE_SCD2: gen_class = GEN_SCD;
      default: gen_class = GEN_NONE;
    endcase
  end

  assign scd_mode     = (gen_class == GEN_SCD);
  assign mode_change  = (mode != mode_q);
  assign counts_clear = mode_change || (mode == CODE_NONE);

  //--------------------------------------------------------------------
  // Polling.LFPS and SCD bursts
  //--------------------------------------------------------------------

  reg  [PHASE_W-1:0] gen_phase_q;
  reg  [        1:0] gen_bit_q;
  reg                gen_lfps_q;
  reg                gen_ending_q;
  reg  [PHASE_W-1:0] gen_end_idle_q;
  reg                gen_after_rx_q;
  reg                gen_lfps_next;
  wire               gen_active;
  wire               gen_end_start;
  wire [        3:0] scd_tx_bits;
  wire               scd_tx_bit;
  wire [PHASE_W-1:0] repeat_last;
  wire               gen_wrap;
  wire               gen_burst_done;
  wire               gen_scd_done;
  wire [PHASE_W-1:0] gen_phase_next;
  wire               rx_seen_for_tx;
  wire               scd_rx_seen;

  assign gen_active = (gen_class != GEN_NONE) && (gen_class == gen_class_q) && !gen_ending_q;
  assign gen_end_start = (gen_class_q == GEN_SCD) && (gen_class != GEN_SCD) && !gen_ending_q;

  assign scd_tx_bits = (mode == CODE_SCD2) ? SCD2_BITS : SCD1_BITS;
  assign scd_tx_bit = scd_tx_bits[gen_bit_q];
  assign repeat_last = !scd_mode ? POLL_REPEAT_LAST :
                       (scd_tx_bit ? SCD1_REPEAT_LAST : SCD0_REPEAT_LAST);

  assign gen_wrap = tb_tick && (gen_phase_q == repeat_last);
  assign gen_burst_done = tb_tick && (gen_phase_q == BURST_LAST);
  assign gen_scd_done = gen_wrap && (gen_bit_q == 2'd3);
  assign gen_phase_next = gen_wrap ? {PHASE_W{1'b0}} :
                          (gen_phase_q + {{(PHASE_W - 1) {1'b0}}, tb_tick});

  // Choose the burst level for the next cycle
  always @(*) begin
    if (gen_active) begin
      gen_lfps_next = (gen_phase_next <= BURST_LAST);
    end else if (gen_ending_q || gen_end_start) begin
      gen_lfps_next = gen_lfps_q && !gen_burst_done;
    end else begin
      gen_lfps_next = 1'b0;
    end
  end

  // Run the generator, and finish an SCD with a closing burst and a long idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q         <= CODE_NONE;
      gen_class_q    <= GEN_NONE;
      gen_phase_q    <= {PHASE_W{1'b0}};
      gen_bit_q      <= 2'd0;
      gen_lfps_q     <= 1'b0;
      gen_ending_q   <= 1'b0;
      gen_end_idle_q <= {PHASE_W{1'b0}};
    end else begin
      mode_q      <= mode;
      gen_class_q <= gen_class;
      gen_lfps_q  <= gen_lfps_next;

      if (gen_end_start) begin
        gen_ending_q   <= 1'b1;
        gen_end_idle_q <= {PHASE_W{1'b0}};
      end else if (gen_ending_q && !gen_lfps_q && tb_tick) begin
        if (gen_end_idle_q == SCD_END_LAST) begin
          gen_ending_q <= 1'b0;
        end else begin
          gen_end_idle_q <= gen_end_idle_q + 1'b1;
        end
      end

      if (gen_active) begin
        gen_phase_q <= gen_phase_next;
        if (gen_wrap) begin
          gen_bit_q <= gen_bit_q + 2'd1;
        end
      end else if ((gen_ending_q || gen_end_start) && gen_lfps_q) begin
        gen_phase_q <= gen_phase_q + {{(PHASE_W - 1) {1'b0}}, tb_tick};
      end else begin
        gen_phase_q <= {PHASE_W{1'b0}};
        gen_bit_q   <= 2'd0;
      end
    end
  end

  //--------------------------------------------------------------------
  // Ping.LFPS and the exit or wake LFPS
  //--------------------------------------------------------------------

  reg               ping_pending_q;
  reg               ping_active_q;
  reg  [PING_W-1:0] ping_ticks_q;
  reg  [       1:0] lp_code_q;
  wire              lp_hold;
  wire              ping_start;

  assign lp_hold    = (lp_lfps_tx == LP_EXIT) || (lp_lfps_tx == LP_WAKE);
  assign ping_start = (lp_lfps_tx == LP_PING) && (lp_code_q != LP_PING);

  // Start each Ping.LFPS on a tick so that its length is exact
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_code_q      <= 2'd0;
      ping_pending_q <= 1'b0;
      ping_active_q  <= 1'b0;
      ping_ticks_q   <= {PING_W{1'b0}};
    end else begin
      lp_code_q <= lp_lfps_tx;
      if (ping_start && !ping_active_q) begin
        ping_pending_q <= 1'b1;
      end else if (ping_pending_q && tb_tick) begin
        ping_pending_q <= 1'b0;
        ping_active_q  <= 1'b1;
        ping_ticks_q   <= {PING_W{1'b0}};
      end else if (ping_active_q && tb_tick) begin
        if (ping_ticks_q == PING_LAST) begin
          ping_active_q <= 1'b0;
        end else begin
          ping_ticks_q <= ping_ticks_q + 1'b1;
        end
      end
    end
  end

  //--------------------------------------------------------------------
  // LBPM
  //--------------------------------------------------------------------

  wire lbpm_tx_lfps;

  generate
    if (GEN2_EN != 0) begin : g_lbpm
      az_lbpm #(
          .TIMER_SCALE(TIMER_SCALE)
      ) u_lbpm (
          .clk(clk),
          .rst_n(rst_n),
          .tb_tick(tb_tick),
          .tx_enable((mode == CODE_LBPM) && !gen_ending_q && !gen_end_start),
          .tx_byte(ltssm_lbpm_tx),
          .tx_lfps(lbpm_tx_lfps),
          .tx_sent(lfps_lbpm_sent),
          .rx_env(lfps_rx_env),
          .rx_valid(lfps_lbpm_rx_valid),
          .rx_byte(lfps_lbpm_rx)
      );
    end else begin : g_no_lbpm
      assign lbpm_tx_lfps       = 1'b0;
      assign lfps_lbpm_sent     = 4'd0;
      assign lfps_lbpm_rx_valid = 1'b0;
      assign lfps_lbpm_rx       = 8'd0;
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_lbpm = ^ltssm_lbpm_tx;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // CP4 holds the line in LFPS once an SCD has ended
  wire continuous_lfps = (mode == CODE_CONTINUOUS) && !gen_ending_q && !gen_end_start;

  // Drive the PHY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_lfps  <= 1'b0;
      lfps_tx_busy <= 1'b0;
    end else begin
      phy_tx_lfps  <= gen_lfps_next || lbpm_tx_lfps || ping_active_q || lp_hold || continuous_lfps;
      lfps_tx_busy <= ping_pending_q || ping_active_q || lp_hold;
    end
  end

  //--------------------------------------------------------------------
  // Receive timing
  //--------------------------------------------------------------------

  reg                 rx_lfps_q;
  reg  [ TIMER_W-1:0] rx_burst_ticks_q;
  reg  [REPEAT_W-1:0] rx_repeat_ticks_q;
  reg                 rx_repeat_ok_q;
  reg                 rx_prev_ok_q;
  reg                 rx_seen_q;
  wire                rx_rise;
  wire                rx_fall;
  wire                rx_burst_ok;
  wire                rx_repeat_ok;
  wire                rx_count_en;

  assign rx_rise = lfps_rx_env && !rx_lfps_q;
  assign rx_fall = !lfps_rx_env && rx_lfps_q;
  assign rx_burst_ok = (rx_burst_ticks_q >= T_LFPS_POLL_BURST_MIN) &&
                       (rx_burst_ticks_q <= T_LFPS_POLL_BURST_MAX);
  assign rx_repeat_ok = (rx_repeat_ticks_q >= T_LFPS_POLL_REPEAT_MIN[REPEAT_W-1:0]) &&
                        (rx_repeat_ticks_q <= T_LFPS_POLL_REPEAT_MAX[REPEAT_W-1:0]);
  assign rx_count_en = (gen_class != GEN_NONE) && !mode_change;

  // Time received bursts and their repeat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_lfps_q         <= 1'b0;
      rx_burst_ticks_q  <= {TIMER_W{1'b0}};
      rx_repeat_ticks_q <= {REPEAT_W{1'b0}};
      rx_repeat_ok_q    <= 1'b0;
    end else begin
      rx_lfps_q <= lfps_rx_env;

      if (rx_rise) begin
        rx_burst_ticks_q <= {TIMER_W{1'b0}};
      end else if (rx_lfps_q && tb_tick && (rx_burst_ticks_q != {TIMER_W{1'b1}})) begin
        rx_burst_ticks_q <= rx_burst_ticks_q + 1'b1;
      end

      if (rx_rise) begin
        rx_repeat_ticks_q <= {REPEAT_W{1'b0}};
        rx_repeat_ok_q    <= rx_repeat_ok;
      end else if (tb_tick && (rx_repeat_ticks_q != {REPEAT_W{1'b1}})) begin
        rx_repeat_ticks_q <= rx_repeat_ticks_q + 1'b1;
      end
    end
  end

  // Count received Polling.LFPS bursts as each ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_prev_ok_q       <= 1'b0;
      rx_seen_q          <= 1'b0;
      lfps_poll_rx_count <= 5'd0;
    end else if (!rx_count_en) begin
      rx_prev_ok_q       <= 1'b0;
      rx_seen_q          <= 1'b0;
      lfps_poll_rx_count <= 5'd0;
    end else if (rx_fall) begin
      rx_prev_ok_q <= rx_burst_ok;
      if (!rx_burst_ok) begin
        lfps_poll_rx_count <= 5'd0;
      end else if (rx_prev_ok_q && rx_repeat_ok_q) begin
        if (lfps_poll_rx_count != COUNT_MAX) begin
          lfps_poll_rx_count <= lfps_poll_rx_count + 5'd1;
        end
      end else begin
        lfps_poll_rx_count <= 5'd1;
      end
      if (rx_burst_ok) begin
        rx_seen_q <= 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------
  // SCD receive
  //--------------------------------------------------------------------

  generate
    if (GEN2_EN != 0) begin : g_scd_rx
      reg        scd_burst_ok_q;
      reg  [2:0] scd_bits_q;
      reg  [2:0] scd_nbits_q;
      reg        scd_aligned_q;
      reg  [4:0] scd_count_q;
      reg        scd_counted_q;
      reg        scd1_seen_q;
      reg        scd2_seen_q;
      wire       scd_is_0;
      wire       scd_is_1;
      wire       scd_bit_valid;
      wire [3:0] scd_bits_next;
      wire [2:0] scd_nbits_next;
      wire       scd1_match;
      wire       scd2_match;
      wire       scd_counted;

      assign scd_is_0 = ({14'd0, rx_repeat_ticks_q} >= T_SCD_REPEAT_0_MIN) &&
                        ({14'd0, rx_repeat_ticks_q} <= T_SCD_REPEAT_0_MAX);
      assign scd_is_1 = ({14'd0, rx_repeat_ticks_q} >= T_SCD_REPEAT_1_MIN) &&
                        ({14'd0, rx_repeat_ticks_q} <= T_SCD_REPEAT_1_MAX);
      assign scd_bit_valid = rx_rise && scd_burst_ok_q && (scd_is_0 || scd_is_1);
      assign scd_bits_next = {scd_is_1, scd_bits_q};
      assign scd_nbits_next = (scd_nbits_q == 3'd4) ? 3'd4 : (scd_nbits_q + 3'd1);
      assign scd1_match = scd_bit_valid && (scd_nbits_next == 3'd4) && (scd_bits_next == SCD1_BITS);
      assign scd2_match = scd_bit_valid && (scd_nbits_next == 3'd4) && (scd_bits_next == SCD2_BITS);
      assign scd_counted = scd2_match || (scd1_match && mode == CODE_SCD1);

      // Collect bits from the repeat of valid bursts, keeping the last three
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scd_burst_ok_q <= 1'b0;
          scd_bits_q     <= 3'd0;
          scd_nbits_q    <= 3'd0;
          scd_aligned_q  <= 1'b0;
        end else begin
          if (rx_fall) begin
            scd_burst_ok_q <= rx_burst_ok;
          end

          if (rx_rise && !scd_bit_valid) begin
            scd_nbits_q   <= 3'd0;
            scd_aligned_q <= 1'b0;
          end else if (scd_bit_valid) begin
            scd_bits_q <= scd_bits_next[3:1];
            if (scd1_match || scd2_match) begin
              scd_nbits_q   <= 3'd0;
              scd_aligned_q <= 1'b1;
            end else begin
              scd_nbits_q <= scd_nbits_next;
              if (scd_nbits_next == 3'd4) begin
                scd_aligned_q <= 1'b0;
              end
            end
          end
        end
      end

      // Count consecutive SCDs and remember which kinds arrived
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scd_count_q   <= 5'd0;
          scd_counted_q <= 1'b0;
          scd1_seen_q   <= 1'b0;
          scd2_seen_q   <= 1'b0;
        end else begin
          // The partner's closing burst and LBPM end the run but not the exchange
          if (counts_clear || !scd_mode) begin
            scd_counted_q <= 1'b0;
          end else if (scd_counted) begin
            scd_counted_q <= 1'b1;
          end

          if (counts_clear || !scd_mode) begin
            scd_count_q <= 5'd0;
          end else if (rx_rise && !scd_bit_valid) begin
            scd_count_q <= 5'd0;
          end else if (scd_counted) begin
            if (!scd_aligned_q) begin
              scd_count_q <= 5'd1;
            end else if (scd_count_q != COUNT_MAX) begin
              scd_count_q <= scd_count_q + 5'd1;
            end
          end else if (scd1_match || (scd_bit_valid && scd_nbits_next == 3'd4)) begin
            scd_count_q <= 5'd0;
          end

          if (ltssm_lfps_tx == CODE_NONE) begin
            scd1_seen_q <= 1'b0;
            scd2_seen_q <= 1'b0;
          end else begin
            if (scd1_match) begin
              scd1_seen_q <= 1'b1;
            end
            if (scd2_match) begin
              scd2_seen_q <= 1'b1;
            end
          end
        end
      end

      assign lfps_scd1_rx      = scd1_seen_q;
      assign lfps_scd2_rx      = scd2_seen_q;
      assign lfps_scd_rx_count = scd_count_q;
      assign scd_rx_seen       = scd_counted_q;
    end else begin : g_no_scd_rx
      assign lfps_scd1_rx      = 1'b0;
      assign lfps_scd2_rx      = 1'b0;
      assign lfps_scd_rx_count = 5'd0;
      assign scd_rx_seen       = 1'b0;
    end
  endgenerate

  //--------------------------------------------------------------------
  // Sent counts
  //--------------------------------------------------------------------

  // A Polling.LFPS counts when its burst ends, an SCD when the next burst starts
  assign rx_seen_for_tx = scd_mode ? scd_rx_seen : rx_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfps_poll_burst_end     <= 1'b0;
      lfps_poll_sent          <= 5'd0;
      lfps_poll_sent_after_rx <= 5'd0;
      gen_after_rx_q          <= 1'b0;
    end else if (counts_clear || !gen_active) begin
      lfps_poll_burst_end     <= 1'b0;
      lfps_poll_sent          <= 5'd0;
      lfps_poll_sent_after_rx <= 5'd0;
      gen_after_rx_q          <= 1'b0;
    end else begin
      lfps_poll_burst_end <= scd_mode ? gen_scd_done : gen_burst_done;

      // Mark a burst or SCD that starts after the partner's was received
      if (scd_mode ? (gen_scd_done || (gen_phase_q == {PHASE_W{1'b0}} && gen_bit_q == 2'd0 &&
                                       !gen_lfps_q)) : (gen_lfps_next && !gen_lfps_q)) begin
        gen_after_rx_q <= rx_seen_for_tx;
      end

      if (scd_mode ? gen_scd_done : gen_burst_done) begin
        if (lfps_poll_sent != COUNT_MAX) begin
          lfps_poll_sent <= lfps_poll_sent + 5'd1;
        end
        if (gen_after_rx_q && lfps_poll_sent_after_rx != COUNT_MAX) begin
          lfps_poll_sent_after_rx <= lfps_poll_sent_after_rx + 5'd1;
        end
      end
    end
  end

  //--------------------------------------------------------------------
  // Exit, Ping.LFPS and warm reset detection
  //--------------------------------------------------------------------

  localparam integer START_W = 4;
  localparam [START_W-1:0] START_MAX = {START_W{1'b1}};
  localparam [START_W-1:0] EXIT_ANSWER = T_LFPS_EXIT_ANSWER[START_W-1:0];

  reg  [START_W-1:0] rx_start_ticks_q;
  reg                rx_exit_long_q;
  wire               rx_answer_due;

  // Count the tick of this cycle too, so that a burst that ends right after its ninth tick
  // is still taken as an exit
  wire rx_exit_length = (rx_burst_ticks_q >= T_LFPS_EXIT_DETECT) ||
                        (tb_tick && (rx_burst_ticks_q == T_LFPS_EXIT_DETECT - 24'd1));

  // Hold an exit back until the partner's LFPS began at least 300 ns ago, because
  // phy_rx_lfps may follow the line with no delay. A burst that ended sooner still
  // reports for a few ticks.
  assign rx_answer_due = (rx_start_ticks_q >= EXIT_ANSWER) &&
                         (rx_lfps_q || (rx_start_ticks_q != START_MAX));

  // Time the burst from its start and remember that it was long enough
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_start_ticks_q <= START_MAX;
      rx_exit_long_q   <= 1'b0;
    end else if (rx_rise) begin
      rx_start_ticks_q <= {START_W{1'b0}};
      rx_exit_long_q   <= 1'b0;
    end else begin
      if (tb_tick && (rx_start_ticks_q != START_MAX)) begin
        rx_start_ticks_q <= rx_start_ticks_q + 1'b1;
      end
      if (rx_lfps_q && rx_exit_length) begin
        rx_exit_long_q <= 1'b1;
      end
    end
  end

  // Classify short bursts as Ping.LFPS and long ones as an exit or wake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfps_rx_exit <= 1'b0;
      lfps_rx_ping <= 1'b0;
    end else begin
      lfps_rx_exit <= rx_exit_long_q && rx_answer_due;
      lfps_rx_ping <= rx_fall && !rx_exit_length && (rx_burst_ticks_q <= T_PING_RX_MAX);
    end
  end

  // Detect warm reset, held until the LFPS ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfps_warm_reset        <= 1'b0;
      lfps_warm_reset_active <= 1'b0;
    end else begin
      lfps_warm_reset <= 1'b0;
      if (rx_fall) begin
        lfps_warm_reset_active <= 1'b0;
      end else if (rx_lfps_q && !lfps_warm_reset_active &&
                   (rx_burst_ticks_q >= T_WARM_RESET_DETECT)) begin
        lfps_warm_reset_active <= 1'b1;
        lfps_warm_reset        <= 1'b1;
      end
    end
  end

endmodule
