// Link, LTSSM and LFPS timer limits
//
// Every value below is a count of 32 ns timebase ticks. A timer that counts N
// ticks from an arbitrary phase runs between (N - 1) x 32 ns and N x 32 ns, so
// each minimum is rounded up by one tick. Values of 100 us and longer, and the
// TSEQ counts, are divided by 2^TIMER_SCALE, which the including module must
// declare as a parameter.

localparam integer TICK_NS = 32;
localparam integer TIMER_W = 24;
localparam [4:0] TICK_DIV_GEN1 = 5'd5;
localparam [4:0] TICK_DIV_GEN2 = 5'd10;

// LTSSM timeouts
localparam [TIMER_W-1:0] T_POLLING_LFPS = 24'd11_250_001 >> TIMER_SCALE;  // 360 ms
localparam [TIMER_W-1:0] T_POLLING_ACTIVE = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_POLLING_CONFIG = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_POLLING_IDLE = 24'd62_501 >> TIMER_SCALE;  // 2 ms
localparam [TIMER_W-1:0] T_RECOVERY_ACTIVE = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_RECOVERY_CONFIG = 24'd187_501 >> TIMER_SCALE;  // 6 ms
localparam [TIMER_W-1:0] T_RECOVERY_IDLE = 24'd62_501 >> TIMER_SCALE;  // 2 ms
localparam [TIMER_W-1:0] T_HOT_RESET_ACTIVE = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_HOT_RESET_EXIT = 24'd62_501 >> TIMER_SCALE;  // 2 ms
localparam [TIMER_W-1:0] T_RX_DETECT_QUIET = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_U0_RECOVERY = 24'd31_251 >> TIMER_SCALE;  // 1 ms
localparam [TIMER_W-1:0] T_UX_EXIT = 24'd187_501 >> TIMER_SCALE;  // 6 ms
localparam [TIMER_W-1:0] T_NO_LFPS_RESPONSE_U12 = 24'd62_501 >> TIMER_SCALE;  // 2 ms
localparam [TIMER_W-1:0] T_NO_LFPS_RESPONSE_U3 = 24'd312_501 >> TIMER_SCALE;  // 10 ms
localparam [TIMER_W-1:0] T_U3_WAKE_RETRY = 24'd3_125_001 >> TIMER_SCALE;  // 100 ms
localparam [3:0] RX_DETECT_ATTEMPTS = 4'd8;

// Link timers, exact in every test
localparam [TIMER_W-1:0] T_U0L = 24'd312;  // 10 us, LUP keepalive
localparam [TIMER_W-1:0] T_PORT_CONFIGURATION = 24'd626;  // 20 us
localparam [TIMER_W-1:0] T_PENDING_HP = 24'd95;  // 3 us
localparam [TIMER_W-1:0] T_CREDIT_HP = 24'd158;  // 5 us
localparam [TIMER_W-1:0] T_PM_LC = 24'd95;  // 3 us
localparam [TIMER_W-1:0] T_PM_ENTRY = 24'd189;  // 6 us

// Polling.LFPS transmit, nominal tBurst 1.0 us and tRepeat 10 us
localparam [TIMER_W-1:0] T_LFPS_POLL_BURST = 24'd31;
localparam [TIMER_W-1:0] T_LFPS_POLL_REPEAT = 24'd312;

// Polling.LFPS receive window, tBurst 0.6 to 1.4 us and tRepeat 6 to 14 us.
// Every receive window of the LFPS engine holds the USB 3.2 range widened by
// 50 ns of envelope delay and one tick each side, rounded outwards.
localparam [TIMER_W-1:0] T_LFPS_POLL_BURST_MIN = 24'd16;  // 0.512 us
localparam [TIMER_W-1:0] T_LFPS_POLL_BURST_MAX = 24'd47;  // 1.504 us
localparam [TIMER_W-1:0] T_LFPS_POLL_REPEAT_MIN = 24'd184;  // 5.888 us
localparam [TIMER_W-1:0] T_LFPS_POLL_REPEAT_MAX = 24'd441;  // 14.112 us

// Warm reset: an LFPS longer than the longest U3 wake burst (10 ms) and
// shorter than the shortest tReset (80 ms)
localparam [TIMER_W-1:0] T_WARM_RESET_DETECT = 24'd562_501 >> TIMER_SCALE;  // 18 ms

// Polling counts
localparam [4:0] LFPS_POLL_TX_MIN = 5'd16;
localparam [4:0] LFPS_POLL_RX_NEEDED = 5'd2;
localparam [4:0] LFPS_POLL_TX_AFTER_RX = 5'd4;
localparam [19:0] TSEQ_COUNT_GEN1 = 20'd65_536 >> TIMER_SCALE;
localparam [19:0] TSEQ_COUNT_GEN2 = 20'd524_288 >> TIMER_SCALE;
localparam [4:0] TS_RX_NEEDED = 5'd8;
localparam [4:0] TS_TX_AFTER_RX = 5'd16;
localparam [4:0] IDLE_RX_NEEDED = 5'd8;
localparam [4:0] IDLE_TX_AFTER_RX = 5'd16;

// SuperSpeedPlus link timers
localparam [TIMER_W-1:0] T_PENDING_HP_SSP = 24'd313;  // 10 us
// LFPS signalling and low-power states. Ticks of 32 ns, minimum rounded up,
// receive windows as for Polling.LFPS.

// SCD transmit: Polling.LFPS bursts whose repeat carries one bit
localparam [TIMER_W-1:0] T_SCD_REPEAT_0 = 24'd234;  // 7.49 us
localparam [TIMER_W-1:0] T_SCD_REPEAT_1 = 24'd391;  // 12.51 us
localparam [TIMER_W-1:0] T_SCD_END_IDLE = 24'd938;  // 30 us, over twice the longest tRepeat

// SCD receive, tRepeat 6 to 9 us is a 0 and 11 to 14 us is a 1
localparam [TIMER_W-1:0] T_SCD_REPEAT_0_MIN = 24'd184;
localparam [TIMER_W-1:0] T_SCD_REPEAT_0_MAX = 24'd284;
localparam [TIMER_W-1:0] T_SCD_REPEAT_1_MIN = 24'd341;
localparam [TIMER_W-1:0] T_SCD_REPEAT_1_MAX = 24'd441;
localparam [3:0] SCD1_BITS = 4'b0010;
localparam [3:0] SCD2_BITS = 4'b1101;

// LBPM transmit: tPWM 2.208 us, tLFPS-0 0.64 us, tLFPS-1 1.568 us
localparam [TIMER_W-1:0] T_LBPM_PWM = 24'd69;
localparam [TIMER_W-1:0] T_LBPM_BIT0 = 24'd20;
localparam [TIMER_W-1:0] T_LBPM_BIT1 = 24'd49;

// LBPM receive: tLFPS-0 0.5 to 0.8 us, tLFPS-1 1.33 to 1.8 us, delimiter
// burst of one tPWM (2.0 to 2.4 us), longest idle inside a message 2.4 us.
// Widened, bit 1 and the delimiter would share 59 ticks. It is given to bit 1
// because a legal bit 1 measures at most 58 ticks and a legal delimiter at
// least 60.
localparam [TIMER_W-1:0] T_LBPM_BIT0_MIN = 24'd13;
localparam [TIMER_W-1:0] T_LBPM_BIT0_MAX = 24'd28;
localparam [TIMER_W-1:0] T_LBPM_BIT1_MIN = 24'd39;
localparam [TIMER_W-1:0] T_LBPM_BIT1_MAX = 24'd59;
localparam [TIMER_W-1:0] T_LBPM_DELIM_MIN = 24'd60;
localparam [TIMER_W-1:0] T_LBPM_DELIM_MAX = 24'd78;
localparam [TIMER_W-1:0] T_LBPM_GAP_MAX = 24'd80;

// Ping.LFPS: 128 ns burst every 200 ms, tBurst 40 to 200 ns on receive.
// Widened, a Ping.LFPS would reach 9 ticks, where a 300 ns exit starts. The
// window stops at 8 ticks, which a 250 ns envelope never exceeds.
localparam [TIMER_W-1:0] T_PING_BURST = 24'd4;
localparam [TIMER_W-1:0] T_PING_RX_MAX = 24'd8;
localparam [TIMER_W-1:0] T_PING_REPEAT = 24'd6_250_000 >> TIMER_SCALE;  // 200 ms

// Exit and wake handshakes
localparam [TIMER_W-1:0] T_LFPS_EXIT_DETECT = 24'd9;  // 256 to 288 ns, above a Ping.LFPS
localparam [TIMER_W-1:0] T_LFPS_EXIT_ANSWER = 24'd11;  // 320 to 352 ns after the envelope rose
localparam [TIMER_W-1:0] T_U1_EXIT_BURST = 24'd33;  // 1.02 to 1.06 us
localparam [TIMER_W-1:0] T_U2_EXIT_BURST = 24'd2_813;  // 90 us, U2 and U3
localparam [TIMER_W-1:0] T_EXIT_AFTER_RX = 24'd20;  // 608 ns after validation, 928 ns after its start
localparam [TIMER_W-1:0] T_HANDSHAKE_FLOOR = 24'd9_376;  // 300 us
localparam [TIMER_W-1:0] T_HANDSHAKE_U12 =
    (T_NO_LFPS_RESPONSE_U12 > T_HANDSHAKE_FLOOR) ? T_NO_LFPS_RESPONSE_U12 : T_HANDSHAKE_FLOOR;
localparam [TIMER_W-1:0] T_HANDSHAKE_U3 =
    (T_NO_LFPS_RESPONSE_U3 > T_HANDSHAKE_FLOOR) ? T_NO_LFPS_RESPONSE_U3 : T_HANDSHAKE_FLOOR;

// U2 inactivity timer unit of 256 us
localparam [TIMER_W-1:0] T_U2_INACTIVITY_UNIT =
    ((24'd8_000 >> TIMER_SCALE) == 24'd0) ? 24'd1 : (24'd8_000 >> TIMER_SCALE);

// Training states added for Gen 2, Compliance and eSS.Inactive
// The LBPM exchange itself is never scaled, so its 12 ms timer stays at least 1 ms
localparam [TIMER_W-1:0] T_POLLING_LBPM_SCALED = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_POLLING_LBPM =
    (T_POLLING_LBPM_SCALED < 24'd31_251) ? 24'd31_251 : T_POLLING_LBPM_SCALED;
localparam [TIMER_W-1:0] T_SS_INACTIVE_QUIET = 24'd375_001 >> TIMER_SCALE;  // 12 ms
localparam [TIMER_W-1:0] T_RATE_SETTLE = 24'd63;  // 2 us
localparam [TIMER_W-1:0] T_POLLING_SCD_LFPS = 24'd1_876;  // 60 us
localparam [TIMER_W-1:0] T_LBPM_FOUR = 24'd3_750;  // 120 us, five LBPMs of 10 x 2.4 us
localparam [4:0] SCD_TX_AFTER_RX = 5'd2;
localparam [4:0] SCD1_TX_MIN = 5'd4;
localparam [4:0] LFPS_POLL_RX_NO_SCD = 5'd16;
localparam [4:0] SCD2_WAIT_SCDS = 5'd5;
localparam [4:0] LFPS_SS_SWITCH_BURSTS = 5'd16;
localparam [3:0] LBPM_RX_NEEDED = 4'd2;
localparam [3:0] LBPM_TX_AFTER_RX = 4'd4;

// Link power management requests and exits
localparam [TIMER_W-1:0] T_PM_REQUEST_WAIT = 24'd3_126;  // 100 us for a software LGO_Ux to go out
