// SerDes PHY model

/* verilator lint_off BLKSEQ */  // Line state is updated at once inside clocked processes
/* verilator lint_off PROCASSINIT */  // Knobs start from their declared values
/* verilator lint_off ZERODLY */  // Clock periods and LFPS delays are knobs set at run time
/* verilator lint_off UNUSEDSIGNAL */  // Statistics are read by the tests through hierarchical names

module tb_phy
  import tb_codec_pkg::*;
(
    // Controller side
    output logic        phy_tx_clk,
    output logic        phy_rx_clk,
    input  logic [31:0] phy_tx_data,
    input  logic        phy_tx_elec_idle,
    input  logic        phy_tx_lfps,
    input  logic        phy_rate,
    input  logic [ 1:0] phy_tx_deemph,
    input  logic [ 1:0] phy_tx_preset,
    input  logic        phy_rx_detect_req,
    output logic        phy_rx_detect_done,
    output logic        phy_rx_detect_present,
    output logic [31:0] phy_rx_data,
    output logic        phy_rx_elec_idle,
    output logic        phy_rx_lfps,

    // Link partner side, transmit on phy_rx_clk and receive on phy_tx_clk
    input  logic [31:0] partner_tx_data,
    input  logic        partner_tx_elec_idle,
    input  logic        partner_tx_lfps,
    input  logic        partner_rate,
    output logic [31:0] partner_rx_data,
    output logic        partner_rx_elec_idle,
    output logic        partner_rx_lfps
);

  // Clock knobs, in ppm of the controller's transmit clock
  real  ppm = 0.0;
  bit   ssc_en = 1'b0;
  real  ssc_khz = 33.0;
  real  ssc_depth_ppm = 5000.0;

  // Line knobs
  bit   invert_to_controller = 1'b0;
  bit   invert_to_partner = 1'b0;
  real  bit_error_rate_to_controller = 0.0;
  real  bit_error_rate_to_partner = 0.0;
  bit   random_offset = 1'b1;
  bit   idle_noise = 1'b0;

  // Lead the next burst to the controller with the first nine bits of its own first word, so
  // that a comma appears one bit before the first symbol
  bit   lead_comma_to_controller = 1'b0;
  int   lead_comma_bursts = 0;
  logic [9:0] lead_comma_first_code = '0;
  realtime t_lead_comma = -1.0;

  // LFPS knobs, period of the waveform in ns
  real  lfps_period_to_controller_ns = 50.0;
  real  lfps_period_to_partner_ns = 50.0;
  real  lfps_start_ns = 10.0;

  // Envelope delay of phy_rx_lfps after the partner's LFPS starts, when zero or more
  real  lfps_detect_to_controller_ns = -1.0;

  // Extra delay of each phy_rx_lfps edge, 0 to 50 ns. With lfps_edge_random each burst draws
  // its own delays up to these, and with lfps_rise_alternate only every other rise is delayed.
  real  lfps_rise_extra_ns = 0.0;
  real  lfps_fall_extra_ns = 0.0;
  bit   lfps_edge_random = 1'b0;
  bit   lfps_rise_alternate = 1'b0;
  int   lfps_rises_to_controller = 0;
  real  lfps_fall_extra_now_ns = 0.0;

  // Receiver detection knobs
  bit   termination = 1'b1;
  real  rx_detect_ns = 500.0;

  // Statistics
  int   detect_requests = 0;
  int   errors_to_controller = 0;
  int   errors_to_partner = 0;
  int   offset_to_controller = 0;
  int   offset_to_partner = 0;
  real  min_rx_ppm = 1.0e9;
  real  max_rx_ppm = -1.0e9;
  logic lfps_line_to_controller = 1'b0;
  logic lfps_line_to_partner = 1'b0;

  localparam real GEN1_HALF_PS = 3200.0;
  localparam real GEN2_HALF_PS = 1600.0;

  // Offset of the recovered clock, with a downspread triangle
  function automatic real rx_offset_ppm();
    real phase;
    real triangle;
    if (!ssc_en) return ppm;
    phase = $realtime * ssc_khz * 1.0e-9;
    phase = phase - $floor(phase);
    triangle = (phase < 0.5) ? 2.0 * phase : 2.0 - 2.0 * phase;
    return ppm - ssc_depth_ppm * triangle;
  endfunction

  // Generate the transmit clock, switching with the rate
  initial begin
    phy_tx_clk = 1'b0;
    forever begin
      #((phy_rate === 1'b1) ? GEN2_HALF_PS : GEN1_HALF_PS);
      phy_tx_clk = !phy_tx_clk;
    end
  end

  // Generate the recovered clock with its offset, at the rate of the far transmitter
  initial begin
    real offset;
    phy_rx_clk = 1'b0;
    #1234.5;
    forever begin
      offset = rx_offset_ppm();
      if (offset < min_rx_ppm) min_rx_ppm = offset;
      if (offset > max_rx_ppm) max_rx_ppm = offset;
      #(((partner_rate === 1'b1) ? GEN2_HALF_PS : GEN1_HALF_PS) / (1.0 + offset * 1.0e-6));
      phy_rx_clk = !phy_rx_clk;
    end
  end

  // A receiver at the other rate sees noise
  function automatic bit rates_differ();
    return (phy_rate === 1'b1) != (partner_rate === 1'b1);
  endfunction
  int rate_mismatch_words = 0;

  // Flip one bit of a word at the given bit error rate
  function automatic logic [31:0] add_errors(input logic [31:0] word, input real rate,
                                             inout int count);
    real draw;
    if (rate <= 0.0) return word;
    draw = real'($urandom) / 4294967296.0;
    if (draw < rate * 32.0) begin
      word[$urandom_range(31, 0)] ^= 1'b1;
      count++;
    end
    return word;
  endfunction

  // Shift a word stream by a bit offset
  function automatic logic [31:0] shift_stream(input logic [31:0] word, input logic [31:0] previous,
                                               input int offset);
    logic [63:0] both = {word, previous};
    return 32'(both >> (32 - offset));
  endfunction

  // Partner to controller data
  logic [31:0] to_controller_previous = '0;
  bit to_controller_active = 1'b0;
  bit to_controller_previous_used = 1'b0;
  logic data_idle_to_controller = 1'b1;
  logic lfps_env_to_controller = 1'b0;

  always @(posedge phy_rx_clk) begin
    logic [31:0] word;
    if (partner_tx_elec_idle !== 1'b0 || partner_tx_lfps === 1'b1) begin
      phy_rx_data <= idle_noise ? $urandom : 32'h0;
      data_idle_to_controller <= 1'b1;
      to_controller_active = 1'b0;
      to_controller_previous_used = 1'b0;
    end else begin
      if (!to_controller_active) begin
        offset_to_controller   = random_offset ? $urandom_range(31, 0) : 0;
        to_controller_previous = idle_noise ? $urandom : 32'h0;
        to_controller_active   = 1'b1;
      end
      word = partner_tx_data;
      if (rates_differ()) begin
        word = $urandom;
        rate_mismatch_words++;
      end
      if (invert_to_controller) word = ~word;
      word = add_errors(word, bit_error_rate_to_controller, errors_to_controller);

      // Put the lead bits last before the burst
      if (lead_comma_to_controller && !to_controller_previous_used) begin
        lead_comma_to_controller = 1'b0;
        lead_comma_bursts++;
        lead_comma_first_code = word[9:0];
        t_lead_comma = $realtime;
        offset_to_controller = $urandom_range(31, 9);
        to_controller_previous[31:23] = word[8:0];
      end
      to_controller_previous_used = 1'b1;
      phy_rx_data <= shift_stream(word, to_controller_previous, offset_to_controller);
      to_controller_previous = word;
      data_idle_to_controller <= 1'b0;
    end
  end

  assign phy_rx_elec_idle = data_idle_to_controller && !lfps_env_to_controller;

  // Controller to partner data
  logic [31:0] to_partner_previous = '0;
  bit to_partner_active = 1'b0;

  always @(posedge phy_tx_clk) begin
    logic [31:0] word;
    if (phy_tx_elec_idle !== 1'b0 || phy_tx_lfps === 1'b1) begin
      partner_rx_data <= 32'h0;
      partner_rx_elec_idle <= 1'b1;
      to_partner_active = 1'b0;
    end else begin
      if (!to_partner_active) begin
        offset_to_partner   = random_offset ? $urandom_range(31, 0) : 0;
        to_partner_previous = '0;
        to_partner_active   = 1'b1;
      end
      word = phy_tx_data;
      if (rates_differ()) begin
        word = $urandom;
        rate_mismatch_words++;
      end
      if (invert_to_partner) word = ~word;
      word = add_errors(word, bit_error_rate_to_partner, errors_to_partner);
      partner_rx_data <= shift_stream(word, to_partner_previous, offset_to_partner);
      to_partner_previous = word;
      partner_rx_elec_idle <= 1'b0;
    end
  end

  // Draw LFPS on the line towards the controller
  initial begin
    forever begin
      wait (partner_tx_lfps === 1'b1);
      #(lfps_start_ns * 1000.0);
      while (partner_tx_lfps === 1'b1) begin
        lfps_line_to_controller = !lfps_line_to_controller;
        #(lfps_period_to_controller_ns * 500.0);
      end
      lfps_line_to_controller = 1'b0;
    end
  end

  initial begin
    forever begin
      wait (phy_tx_lfps === 1'b1);
      #(lfps_start_ns * 1000.0);
      while (phy_tx_lfps === 1'b1) begin
        lfps_line_to_partner = !lfps_line_to_partner;
        #(lfps_period_to_partner_ns * 500.0);
      end
      lfps_line_to_partner = 1'b0;
    end
  end

  // Detect LFPS: each envelope edge lags the burst by the start delay and half a period
  initial begin
    phy_rx_lfps = 1'b0;
    lfps_env_to_controller = 1'b0;
  end

  // The envelope edges get 7.3 ps more than the nominal delay. With round delays they could
  // fall on a phy_rx_clk edge, which an asynchronous input never does.
  localparam real LFPS_EDGE_SKEW_PS = 7.3;

  always @(partner_tx_lfps) begin
    automatic logic level = (partner_tx_lfps === 1'b1);
    automatic real  delay = lfps_start_ns * 1000.0 + lfps_period_to_controller_ns * 500.0 +
        LFPS_EDGE_SKEW_PS;
    if (lfps_detect_to_controller_ns >= 0.0)
      delay = lfps_detect_to_controller_ns * 1000.0 + LFPS_EDGE_SKEW_PS;

    // Draw the edge delays of this burst as it starts
    if (level) begin
      automatic real rise_ns = lfps_rise_extra_ns;
      lfps_fall_extra_now_ns = lfps_fall_extra_ns;
      if (lfps_edge_random) begin
        rise_ns = lfps_rise_extra_ns * real'($urandom_range(1000, 0)) / 1000.0;
        lfps_fall_extra_now_ns = lfps_fall_extra_ns * real'($urandom_range(1000, 0)) / 1000.0;
      end
      if (lfps_rise_alternate && lfps_rises_to_controller % 2 == 1) rise_ns = 0.0;
      lfps_rises_to_controller++;
      delay += rise_ns * 1000.0;
    end else begin
      delay += lfps_fall_extra_now_ns * 1000.0;
    end
    fork
      begin
        #(delay);
        lfps_env_to_controller = level;
        phy_rx_lfps = level;
      end
    join_none
  end

  initial partner_rx_lfps = 1'b0;

  // Envelope delay of partner_rx_lfps after the controller's LFPS edges, in ps
  function automatic real lfps_delay_to_partner_ps();
    return lfps_start_ns * 1000.0 + lfps_period_to_partner_ns * 500.0 + LFPS_EDGE_SKEW_PS;
  endfunction

  always @(phy_tx_lfps) begin
    automatic logic level = (phy_tx_lfps === 1'b1);
    automatic real  delay = lfps_delay_to_partner_ps();
    fork
      begin
        #(delay);
        partner_rx_lfps = level;
      end
    join_none
  end

  //---------------------------------------------------------------------------
  // Transmitter equalization and compliance patterns

  // -6 dB de-emphasis and the unused code are never applied at Gen 1
  int bad_deemph_words = 0;

  // Check from the first electrical idle on. Before its first clock edge, a register behind the
  // link reset synchronizer still holds its start value in a two-state simulator, because its
  // reset is already low at time zero and gives no falling edge.
  bit tx_idle_seen = 1'b0;

  always @(posedge phy_tx_clk) begin
    if (phy_tx_elec_idle === 1'b1) tx_idle_seen = 1'b1;
    if (tx_idle_seen && phy_tx_elec_idle === 1'b0 && phy_tx_lfps !== 1'b1 && phy_rate === 1'b0 &&
        (phy_tx_deemph === 2'd0 || phy_tx_deemph === 2'd3)) begin
      if (bad_deemph_words == 0)
        $error("PHY: phy_tx_deemph %0d on a Gen 1 word", phy_tx_deemph);
      bad_deemph_words++;
    end
  end

  // Record what the transmitter sends, a word per phy_tx_clk
  bit capture_tx = 1'b0;
  logic [31:0] captured_words[$];
  logic [1:0] captured_deemph[$];
  logic [1:0] captured_preset[$];
  bit captured_rate[$];
  bit captured_idle[$];
  bit captured_lfps[$];

  always @(posedge phy_tx_clk) begin
    if (capture_tx) begin
      captured_words.push_back(phy_tx_data);
      captured_deemph.push_back(phy_tx_deemph);
      captured_preset.push_back(phy_tx_preset);
      captured_rate.push_back(phy_rate === 1'b1);
      captured_idle.push_back(phy_tx_elec_idle !== 1'b0);
      captured_lfps.push_back(phy_tx_lfps === 1'b1);
    end
  end

  function automatic void clear_capture();
    captured_words.delete();
    captured_deemph.delete();
    captured_preset.delete();
    captured_rate.delete();
    captured_idle.delete();
    captured_lfps.delete();
  endfunction

  // Bits of the captured words from a word on, bit 0 first
  function automatic void captured_bits(input int first_word, ref bit bits[$]);
    bits.delete();
    for (int w = first_word; w < captured_words.size(); w++)
    for (int b = 0; b < 32; b++) bits.push_back(captured_words[w][b]);
  endfunction

  // Every captured word from a word on has this state; the first mismatch is described
  function automatic string check_line(input int first_word, input bit rate, input bit lfps,
                                       input logic [1:0] deemph, input logic [1:0] preset);
    for (int w = first_word; w < captured_words.size(); w++) begin
      if (captured_rate[w] != rate || captured_lfps[w] != lfps ||
          (!lfps && captured_idle[w]) || (!rate && captured_deemph[w] !== deemph) ||
          (rate && captured_preset[w] !== preset))
        return $sformatf(
            "word %0d: rate %0d, LFPS %0d, idle %0d, de-emphasis %0d, preset %0d, expected rate %0d, LFPS %0d, de-emphasis %0d, preset %0d",
            w, captured_rate[w], captured_lfps[w], captured_idle[w], captured_deemph[w],
            captured_preset[w], rate, lfps, deemph, preset);
    end
    return "";
  endfunction

  // Gen 1: one symbol repeated with running disparity, at any bit offset
  function automatic string check_gen1_repeat(input int first_word, input logic [7:0] value,
                                              input bit k);
    bit stream[$];
    bit pattern[40];
    bit rd = 1'b0;
    logic [10:0] coded;
    captured_bits(first_word, stream);
    for (int c = 0; c < 4; c++) begin
      coded = encode_8b10b(value, k, rd);
      rd = coded[10];
      for (int b = 0; b < 10; b++) pattern[10*c+b] = coded[b];
    end
    for (int offset = 0; offset < 40; offset++) begin
      bit match = 1'b1;
      foreach (stream[i]) begin
        if (stream[i] != pattern[(i+offset)%40]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) return "";
    end
    return $sformatf("%0d bits are not %s%0d.%0d repeated", stream.size(), k ? "K" : "D",
                     value[4:0], value[7:5]);
  endfunction

  // Gen 1: scrambled D0.0, so the decoded bytes are the scrambler's output
  function automatic string check_gen1_scrambled_zeros(input int first_word);
    bit stream[$];
    bit output_bits[$];
    logic [7:0] decoded[logic [9:0]];
    for (int v = 0; v < 256; v++) begin
      decoded[code_of(8'(v), 1'b0, 1'b0)] = 8'(v);
      decoded[code_of(8'(v), 1'b0, 1'b1)] = 8'(v);
    end
    captured_bits(first_word, stream);
    for (int offset = 0; offset < 10; offset++) begin
      logic [7:0] bytes[$];
      bit rd;
      bit good = 1'b1;
      for (int start = offset; start + 10 <= stream.size(); start += 10) begin
        logic [9:0] code;
        for (int b = 0; b < 10; b++) code[b] = stream[start+b];
        if (!decoded.exists(code)) begin
          good = 1'b0;
          break;
        end
        bytes.push_back(decoded[code]);
      end
      if (!good || bytes.size() < 40) continue;

      // Encode the bytes again from the first code's disparity and compare every bit
      for (int first_rd = 0; first_rd < 2; first_rd++) begin
        bit same = 1'b1;
        rd = 1'(first_rd);
        foreach (bytes[i]) begin
          logic [10:0] coded = encode_8b10b(bytes[i], 1'b0, rd);
          rd = coded[10];
          for (int b = 0; b < 10; b++) if (coded[b] != stream[offset+10*i+b]) same = 1'b0;
          if (!same) break;
        end
        if (!same) continue;

        // The scrambler's output bits follow x^16 + x^5 + x^4 + x^3 + 1
        output_bits.delete();
        foreach (bytes[i]) for (int b = 0; b < 8; b++) output_bits.push_back(bytes[i][b]);
        for (int n = 0; n + 16 < output_bits.size(); n++) begin
          if (output_bits[n+16] !=
              (output_bits[n] ^ output_bits[n+3] ^ output_bits[n+4] ^ output_bits[n+5]))
            return $sformatf("decoded byte %0d breaks the Gen 1 scrambler sequence", n / 8);
        end
        return "";
      end
    end
    return $sformatf("%0d bits are not 8b/10b data codes with the right disparity",
                     stream.size());
  endfunction

  // Gen 1 raw words: four of ones, then four of zeros
  function automatic string check_raw_runs(input int first_word);
    int phase = -1;
    for (int p = 0; p < 8; p++) begin
      bit match = 1'b1;
      for (int w = first_word; w < captured_words.size(); w++) begin
        if (captured_words[w] !== ((((w - first_word + p) / 4) % 2 == 0) ? 32'hFFFF_FFFF : 32'h0))
        begin
          match = 1'b0;
          break;
        end
      end
      if (match) phase = p;
    end
    if (phase < 0)
      return $sformatf("%0d words are not four words of ones and four of zeros in turn",
                       captured_words.size() - first_word);
    return "";
  endfunction

  // Gen 2: data blocks at one block offset; their symbols in order, bit 0 first
  function automatic string gen2_data_bits(input int first_word, ref bit data[$]);
    bit stream[$];
    captured_bits(first_word, stream);
    for (int offset = 0; offset < G2_BLOCK_BITS; offset++) begin
      bit match = 1'b1;
      for (int start = offset; start + 4 <= stream.size(); start += G2_BLOCK_BITS) begin
        for (int b = 0; b < 4; b++) if (stream[start+b] != G2_HDR_DATA[b]) match = 1'b0;
        if (!match) break;
      end
      if (!match) continue;
      data.delete();
      for (int start = offset; start + G2_BLOCK_BITS <= stream.size(); start += G2_BLOCK_BITS)
      for (int b = 4; b < G2_BLOCK_BITS; b++) data.push_back(stream[start+b]);
      return "";
    end
    return $sformatf("%0d bits hold no run of data block headers", stream.size());
  endfunction

  // Gen 2 data of one byte repeated, unscrambled
  function automatic string check_gen2_repeat(input int first_word, input logic [7:0] value);
    bit data[$];
    string problem = gen2_data_bits(first_word, data);
    if (problem != "") return problem;
    foreach (data[i])
    if (data[i] != value[i%8])
      return $sformatf("data bit %0d of the blocks is not from %02hh repeated", i, value);
    return "";
  endfunction

  // Gen 2 scrambled zeros: the data is the scrambler's output, x^23 + x^21 + x^16 + x^8 + x^5 +
  // x^2 + 1
  function automatic string check_gen2_scrambled_zeros(input int first_word);
    bit data[$];
    string problem = gen2_data_bits(first_word, data);
    if (problem != "") return problem;
    for (int n = 0; n + 23 < data.size(); n++) begin
      if (data[n+23] != (data[n] ^ data[n+2] ^ data[n+5] ^ data[n+8] ^ data[n+16] ^ data[n+21]))
        return $sformatf("data bit %0d of the blocks breaks the Gen 2 scrambler sequence",
                         n + 23);
    end
    return "";
  endfunction

  // Gen 2 LFSR15 sequence of CP12: x^15 + x^14 + 1, each new bit the XOR of the bits 15 and 14
  // steps back
  function automatic string check_gen2_lfsr15(input int first_word);
    bit data[$];
    string problem = gen2_data_bits(first_word, data);
    int count_ones = 0;
    if (problem != "") return problem;
    for (int n = 0; n + 15 < data.size(); n++) begin
      if (data[n+15] != (data[n] ^ data[n+1]))
        return $sformatf("data bit %0d of the blocks breaks the LFSR15 sequence", n + 15);
    end
    foreach (data[i]) count_ones += int'(data[i]);
    if (count_ones == 0 || count_ones == data.size()) return "the LFSR15 data is constant";
    return "";
  endfunction

  // Record the whole Gen 2 run of Compliance, for the checks across its patterns
  localparam logic [14:0] CP12_SEED = 15'h7FFF;
  bit capture_run = 1'b0;
  logic [31:0] run_words[$];
  logic [1:0] run_preset[$];

  always @(posedge phy_tx_clk) begin
    if (capture_run && phy_rate === 1'b1 && phy_tx_elec_idle === 1'b0) begin
      run_words.push_back(phy_tx_data);
      run_preset.push_back(phy_tx_preset);
    end
  end

  // Data symbol of a Gen 2 pattern: 0 scrambled zeros, 1 AAh, 2 CCh, 3 LFSR15
  function automatic logic [7:0] gen2_pattern_symbol(input int kind, input logic [22:0] lfsr,
                                                     input logic [14:0] lfsr15);
    logic [7:0] symbol;
    logic [14:0] state = lfsr15;
    case (kind)
      0: return lfsr2_mask(lfsr);
      1: return 8'hAA;
      2: return 8'hCC;
      default: begin
        for (int i = 0; i < 8; i++) begin
          symbol[i] = state[14];
          state = {state[13:0], state[14] ^ state[13]};
        end
        return symbol;
      end
    endcase
  endfunction

  function automatic logic [14:0] lfsr15_next(input logic [14:0] lfsr15);
    logic [14:0] state = lfsr15;
    for (int i = 0; i < 8; i++) state = {state[13:0], state[14] ^ state[13]};
    return state;
  endfunction

  // The Gen 2 run from its first SYNC: CP9 zeros scrambled from the seed, then AAh, CCh, the
  // LFSR15 sequence from 7FFFh and zeros again with the scrambler carried on. The preset stays
  // normal through CP12, turns to preshoot only at most ten words ahead of the zeros of CP13,
  // and then steps through de-emphasis only, none and normal.
  function automatic string check_gen2_run();
    logic [1:0] presets[4] = '{2'd1, 2'd2, 2'd3, 2'd0};
    int stage_kind[5] = '{0, 1, 2, 3, 0};
    logic [G2_BLOCK_BITS-1:0] sync = g2_sync_bits();
    logic [22:0] lfsr = SCR2_SEED;
    logic [14:0] lfsr15 = CP12_SEED;
    bit bits[$];
    int stage = 0;
    int stage_start[5] = '{-1, -1, -1, -1, -1};
    int position = -1;
    int step = -1;
    int first_preshoot = -1;
    foreach (run_words[w]) for (int b = 0; b < 32; b++) bits.push_back(run_words[w][b]);

    // Block boundary and scrambler seed at the SYNC
    for (int start = 0; start + G2_BLOCK_BITS <= bits.size() && position < 0; start++) begin
      bit match = 1'b1;
      for (int b = 0; b < G2_BLOCK_BITS; b++) begin
        if (bits[start+b] != sync[b]) begin
          match = 1'b0;
          break;
        end
      end
      if (match) position = start + G2_BLOCK_BITS;
    end
    if (position < 0) return "no SYNC block at the start of the Gen 2 run";
    stage_start[0] = position / 32;

    // Data blocks, each symbol of the current stage or the first of the next one
    for (; position + G2_BLOCK_BITS <= bits.size(); position += G2_BLOCK_BITS) begin
      for (int b = 0; b < 4; b++)
      if (bits[position+b] != G2_HDR_DATA[b])
        return $sformatf("block at word %0d is not a data block", position / 32);
      for (int i = 0; i < G2_BLOCK_SYMBOLS; i++) begin
        int at = position + 4 + 8 * i;
        logic [7:0] symbol;
        for (int b = 0; b < 8; b++) symbol[b] = bits[at+b];
        if (symbol != gen2_pattern_symbol(stage_kind[stage], lfsr, lfsr15)) begin
          if (stage == 4 ||
              symbol != gen2_pattern_symbol(stage_kind[stage+1], lfsr, CP12_SEED))
            return $sformatf("symbol at word %0d bit %0d is %02hh, not the data of CP%0d", at / 32,
                             at % 32, symbol, stage + 9);
          stage++;
          stage_start[stage] = at / 32;
          lfsr15 = CP12_SEED;
        end
        lfsr = lfsr2_next(lfsr);
        if (stage_kind[stage] == 3) lfsr15 = lfsr15_next(lfsr15);
      end
    end
    if (stage != 4) return $sformatf("the Gen 2 run ends in the data of CP%0d", stage + 9);

    // Presets in their order, the first change just ahead of the zeros of CP13
    foreach (run_preset[w]) begin
      if (run_preset[w] === (step < 0 ? 2'd0 : presets[step])) continue;
      if (step < 3 && run_preset[w] === presets[step+1]) begin
        step++;
        if (step == 0) first_preshoot = w;
        continue;
      end
      return $sformatf("preset %0d at word %0d, expected %0d or the next of the sequence",
                       run_preset[w], w, step < 0 ? 0 : presets[step]);
    end
    if (step != 3) return $sformatf("%0d of the four preset changes after CP12", step + 1);
    if (first_preshoot < stage_start[4] - 10 || first_preshoot > stage_start[4] + 1)
      return $sformatf("preshoot only from word %0d, the zeros of CP13 from word %0d",
                       first_preshoot, stage_start[4]);
    return "";
  endfunction

  // Answer receiver detection
  initial begin
    phy_rx_detect_done = 1'b0;
    phy_rx_detect_present = 1'b0;
    forever begin
      do @(posedge phy_tx_clk); while (phy_rx_detect_req !== 1'b1);
      detect_requests++;
      #(rx_detect_ns * 1000.0);
      @(posedge phy_tx_clk);
      phy_rx_detect_done <= 1'b1;
      phy_rx_detect_present <= termination;
      @(posedge phy_tx_clk);
      phy_rx_detect_done <= 1'b0;
      @(posedge phy_tx_clk);
      if (phy_rx_detect_req === 1'b1)
        $error("PHY: phy_rx_detect_req still high a cycle after done");
      phy_rx_detect_present <= 1'b0;
    end
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on ZERODLY */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
