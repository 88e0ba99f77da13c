// LFPS tests with a delayed receive envelope

  string lfps_delay_tests[$] = '{
      "lfps_delay_burst_min_repeat_min",
      "lfps_delay_burst_min_repeat_max",
      "lfps_delay_burst_max_repeat_min",
      "lfps_delay_repeat_min_short",
      "lfps_delay_random",
      "lfps_delay_scd_min",
      "lfps_delay_scd_max",
      "lfps_delay_lbpm_min",
      "lfps_delay_lbpm_max",
      "lfps_delay_u1_exit",
      "lfps_delay_warm_reset"
  };

  // Largest envelope delay on each edge that the PHY interface allows, in ns
  localparam real ENVELOPE_DELAY_MAX_NS = 50.0;

  // Set the extra envelope delays of the PHY model
  task automatic envelope_delay(input real rise_ns, input real fall_ns, input bit random_each,
                                input bit alternate);
    tb.phy.lfps_rise_extra_ns = rise_ns;
    tb.phy.lfps_fall_extra_ns = fall_ns;
    tb.phy.lfps_edge_random = random_each;
    tb.phy.lfps_rise_alternate = alternate;
    note($sformatf("envelope delayed %s%0.0f ns on the rise%s, %0.0f ns on the fall",
                   random_each ? "up to " : "", rise_ns, alternate ? " of every other burst" : "",
                   fall_ns));
  endtask

  // Train from Polling.LFPS bursts of the given tBurst and tRepeat
  task automatic polling_with_delay(input real burst_ns, input real repeat_ns);
    tb.host.lfps_burst_ns = burst_ns;
    tb.host.lfps_repeat_ns = repeat_ns;
    note($sformatf("tBurst %0.0f ns, tRepeat %0.0f ns", burst_ns, repeat_ns));
    bring_up();
    check(status[4:0] == LT_U0, $sformatf("LINK_STATUS.STATE %0d after training, expected %0d",
                                          status[4:0], LT_U0));
    check(tb.phy.lfps_rises_to_controller > 0, "no LFPS envelope reached the controller");
    hold(hold_us / 4.0);
  endtask

  // Reach Polling.PortMatch through an SCD exchange
  task automatic scd_with_delay(input real burst_ns, input real repeat0_ns, input real repeat1_ns);
    tb.host.scd_burst_ns = burst_ns;
    tb.host.scd_repeat0_ns = repeat0_ns;
    tb.host.scd_repeat1_ns = repeat1_ns;
    note($sformatf("SCD tBurst %0.0f ns, tRepeat %0.0f ns for 0 and %0.0f ns for 1", burst_ns,
                   repeat0_ns, repeat1_ns));
    reach_rxeq();
    check(model.first_visit(LT_POLLING_PORTMATCH) >= 0.0, "Polling.PortMatch not reached");
    check(status[LINK_STATUS_RATE] == 1'b1 || SELF, "Polling.RxEQ reached at Gen 1");
  endtask

  // Reach Polling.RxEQ at Gen 2 through an LBPM exchange
  task automatic lbpm_with_delay(input real pwm_ns, input real zero_ns, input real one_ns);
    tb.host.lbpm_pwm_ns = pwm_ns;
    tb.host.lbpm_zero_ns = zero_ns;
    tb.host.lbpm_one_ns = one_ns;
    note($sformatf("LBPM tPWM %0.0f ns, tLFPS-0 %0.0f ns, tLFPS-1 %0.0f ns", pwm_ns, zero_ns,
                   one_ns));
    reach_rxeq();
    check(status[LINK_STATUS_RATE] == 1'b1 || SELF, "Polling.RxEQ reached at Gen 1");
  endtask

  task automatic run_lfps_delay_test();
    logic [31:0] value;
    realtime mark;

    // Clear LINK_CTRL.GEN1_ONLY on the large build, so that Gen 1 training comes by the
    // fallback from SCD1 and the host must send enough bursts for it
    if ($test$plusargs("gen1_only_clear")) begin
      gen1_only = 1'b0;
      lfps_counts = 1'b0;
      tb.host.lfps_tx_min = 24;
    end

    case (name)

      // TD6.5 at the shortest burst, the rise late by the full delay
      "lfps_delay_burst_min_repeat_min": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        polling_with_delay(600.0, 6000.0);
      end
      "lfps_delay_burst_min_repeat_max": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        polling_with_delay(600.0, 14000.0);
      end

      // TD6.5 at the longest burst, the fall late by the full delay
      "lfps_delay_burst_max_repeat_min": begin
        envelope_delay(0.0, ENVELOPE_DELAY_MAX_NS, 1'b0, 1'b0);
        polling_with_delay(1400.0, 6000.0);
      end

      // Every other rise is late, so every other repeat is 50 ns short of 6 us
      "lfps_delay_repeat_min_short": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b1);
        polling_with_delay(1000.0, 6000.0);
      end

      // Both edges late by a random amount in each burst
      "lfps_delay_random": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, ENVELOPE_DELAY_MAX_NS, 1'b1, 1'b0);
        polling_with_delay(600.0, 6000.0);
      end

      // SCD1 and SCD2 at the shortest times with a late rise, and at the longest times
      "lfps_delay_scd_min": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        scd_with_delay(600.0, 6000.0, 11000.0);
      end
      "lfps_delay_scd_max": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, ENVELOPE_DELAY_MAX_NS, 1'b1, 1'b0);
        scd_with_delay(1400.0, 9000.0, 14000.0);
      end

      // LBPM with short bits shortened and long bits lengthened
      "lfps_delay_lbpm_min": begin
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        lbpm_with_delay(2000.0, 500.0, 1330.0);
      end
      "lfps_delay_lbpm_max": begin
        envelope_delay(0.0, ENVELOPE_DELAY_MAX_NS, 1'b0, 1'b0);
        lbpm_with_delay(2400.0, 800.0, 1800.0);
      end

      // TD7.23 at the 300 ns minimum of tLFPS-Exit, the rise late by the full delay
      "lfps_delay_u1_exit": begin
        link_up();
        write_link_ctrl(-1);
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        tb.host.lp_initiator_fixed_ns = 300.0;
        host_exit(1, 0.0, "U1, host LFPS of 300 ns, envelope 250 ns");
        tb.host.lp_initiator_fixed_ns = 0.0;
        link_done();
      end

      // Warm reset in U0 at the 80 ms minimum of tReset, scaled as the other timers
      "lfps_delay_warm_reset": begin
        link_up();
        envelope_delay(ENVELOPE_DELAY_MAX_NS, 0.0, 1'b0, 1'b0);
        register_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
        tb.host.enable = 1'b0;
        tb.host.send_warm_reset(80.0e6 / (2.0 ** TIMER_SCALE));
        mark = $realtime;
        tb.host.enable = 1'b1;
        wait_state(LT_U0, training_limit_us(), "training after the warm reset");
        wait_host_u0();
        check(model.first_visit(LT_RX_DETECT_RESET, mark - 1.0e9) >= 0.0 ||
                  model.first_visit(LT_RX_DETECT_ACTIVE, mark - 1.0e9) >= 0.0,
              "no Rx.Detect after the warm reset");
        register_read(REG_IRQ_STATUS, value);
        check(value[IRQ_WARM_RESET], $sformatf("IRQ_STATUS 0x%08h, expected WARM_RESET", value));
      end

      default: check(0, $sformatf("unknown LFPS delay test %s", name));
    endcase
  endtask
