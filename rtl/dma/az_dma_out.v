// OUT data mover

module az_dma_out #(
    parameter integer OUT_EPS    = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_cfg,

    // Descriptors from the ring unit
    input wire desc_valid,
    output wire desc_take,
    input wire [3:0] desc_ep,
    input wire [63:0] desc_addr,
    input wire [23:0] desc_len,
    input wire abort_ep,
    input wire release_ep,
    input wire [OUT_EPS:0] abort_ring,

    // Completions, in the order descriptors were taken
    output wire done_valid,
    input wire done_ready,
    output wire [3:0] done_code,
    output wire [23:0] done_len,
    output wire boundary,
    output wire parkable,

    // Parked descriptors and the bytes each has written
    output wire [OUT_EPS:0] parked,
    // Builds with fewer endpoints use the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [3:0] park_query_ep,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [23:0] park_query_len,

    // OUT buffer drain
    input wire [OUT_EPS:0] epb_out_avail,
    input wire [11*(OUT_EPS+1)-1:0] epb_out_len,
    output wire dob_valid,
    input wire dob_ready,
    output wire dob_release,
    output wire [3:0] dob_ep,
    output wire [6:0] dob_word,
    input wire dob_rdata_valid,
    input wire [63:0] dob_rdata,
    input wire dob_rdata_err,

    // Buffer writes
    output wire data_req_valid,
    input wire data_req_ready,
    output wire [AXI_ADDR_W-1:0] data_req_addr,
    output wire [5:0] data_req_beats,
    output wire wd_valid,
    input wire wd_ready,
    output wire [63:0] wd_data,
    output wire [7:0] wd_strb,
    input wire resp_valid,
    input wire resp_err
);

  localparam [3:0] CODE_SUCCESS = 4'd1;
  localparam [3:0] CODE_SHORT = 4'd2;
  localparam [3:0] CODE_ABORTED = 4'd3;
  localparam [3:0] CODE_DATA_ERROR = 4'd4;
  localparam [3:0] CODE_AXI_ERROR = 4'd5;
  localparam [10:0] MAX_PACKET_LIMIT = 11'd1024;

  // Issue steps
  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_OPEN = 2'd1;
  localparam [1:0] ISSUE_CALC = 2'd2;
  localparam [1:0] ISSUE_SEND = 2'd3;

  // Segment records for the drain side: offset, bytes, first byte lane, release, B slot
  localparam integer SEG_DEPTH = 8;
  localparam integer PTR_W = 4;
  localparam integer SEG_W = 10 + 9 + 3 + 1 + 3;

  // Burst records for the response side: burst, descriptor end, packet end, code, bytes
  localparam integer BURST_W = 1 + 1 + 1 + 4 + 9;

  // Drain reads in flight and their data
  localparam integer READS_MAX = 8;
  localparam integer META_W = 1 + 3 + 4 + 3 + 1;

  integer scan;

  localparam integer OUT_N = OUT_EPS + 1;
  localparam integer OUT_IDX_W = (OUT_N > 1) ? $clog2(OUT_N) : 1;
  // Parked places are read by an endpoint number, so they have a power-of-two count
  localparam integer OUT_P2 = 1 << OUT_IDX_W;

  // ---------------------------------------------------------------------
  // Issue side
  // ---------------------------------------------------------------------

  reg [1:0] issue_state_q;
  reg [3:0] ep_q;
  reg [55:0] addr_high_q;
  reg [28:0] addr_low_inc_q;
  reg [27:0] addr_top_inc_q;
  reg [7:0] addr_low_q;
  reg [23:0] remain_q;
  reg packet_open_q;
  reg [10:0] packet_off_q;
  reg packet_short_q;
  reg release_pending_q;
  reg [1:0] holdoff_q;

  reg [8:0] step_q;
  reg step_packet_end_q;
  reg step_desc_end_q;
  reg [3:0] step_code_q;

  reg [SEG_W-1:0] seg_q[0:SEG_DEPTH-1];
  reg [PTR_W-1:0] seg_wr_q;
  reg [PTR_W-1:0] seg_rd_q;
  reg [BURST_W-1:0] burst_q[0:SEG_DEPTH-1];
  reg [PTR_W-1:0] burst_wr_q;
  reg [PTR_W-1:0] burst_rd_q;
  reg [SEG_DEPTH-1:0] burst_ecc_q;
  reg [SEG_DEPTH-1:0] burst_void_q;

  reg error_q;
  reg ecc_stop_q;
  // Hold an abort off while a packet is being issued, so that a packet is
  // written whole or not at all. The rest of a packet left open between two
  // descriptors is released at the abort, because no descriptor follows it.
  wire packet_issuing = packet_open_q & (issue_state_q != ISSUE_IDLE);
  wire error_stop = error_q | ecc_stop_q;
  wire stop = (abort_ep & ~packet_issuing) | error_stop;

  wire seg_room = ((seg_wr_q - seg_rd_q) < SEG_DEPTH[PTR_W-1:0]);
  wire seg_empty = (seg_wr_q == seg_rd_q);
  wire burst_room = ((burst_wr_q - burst_rd_q) < SEG_DEPTH[PTR_W-1:0]);
  wire burst_empty = (burst_wr_q == burst_rd_q);
  wire both_room = seg_room & burst_room;

  wire [32*16-1:0] cfg_all = {{(32 * (15 - OUT_EPS)) {1'b0}}, reg_ep_out_cfg};
  wire [10:0] cfg_max_packet = cfg_all[32*ep_q+3+:11];
  wire [10:0] max_packet = (cfg_max_packet == 11'd0 || cfg_max_packet > MAX_PACKET_LIMIT) ?
      MAX_PACKET_LIMIT : cfg_max_packet;
  wire [11*16-1:0] len_all = {{(11 * (15 - OUT_EPS)) {1'b0}}, epb_out_len};
  wire [10:0] avail_len = len_all[11*ep_q+:11];
  wire [15:0] avail_all = {{(15 - OUT_EPS) {1'b0}}, epb_out_avail};
  wire packet_ready = avail_all[ep_q] & ~release_pending_q & (holdoff_q == 2'd0);

  // Register the endpoint's enable in step with the OUT buffer's own
  // The endpoint changes only at a take with no packet held, since a packet
  // that runs on into the next descriptor keeps its endpoint, so the cycle in
  // which the flop still shows the previous endpoint does not count.
  reg ep_enabled_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ep_enabled_q <= 1'b0;
    else ep_enabled_q <= cfg_all[32*ep_q];
  end

  // Void the packet held across a disable of its endpoint
  // The buffer empties the endpoint at once, and a new packet can be committed
  // into the same slot as soon as the endpoint is enabled again. No further
  // burst is issued for a void packet. Its words left in issued bursts are
  // served as zeros without a buffer read and written with no byte strobe,
  // its release is kept from the buffer, and its bytes are taken out of the
  // descriptor's count.
  reg void_q;
  reg ep_fresh_q;
  wire packet_held = packet_open_q | release_pending_q;
  wire void_now = void_q | (packet_held & ~ep_enabled_q & ~ep_fresh_q);

  // Burst size: to the next 256-byte boundary, the packet end or the buffer end
  // Room to the page end and the bytes left, taken in the open step ahead of
  // the calculation, which always follows it
  reg [8:0] page_room_q;
  reg [10:0] remain_small_q;
  always @(posedge clk) begin
    page_room_q <= 9'd256 - {1'b0, addr_low_q};
    remain_small_q <= (remain_q[23:11] != 13'd0) ? 11'd2047 : remain_q[10:0];
  end
  wire [8:0] page_room = page_room_q;
  // Bytes of the packet still to move, kept beside the offset
  reg [10:0] packet_left_q;
  wire [10:0] packet_left = packet_left_q;
  wire [10:0] remain_small = remain_small_q;
  wire [10:0] step_a = ({2'b00, page_room} < packet_left) ? {2'b00, page_room} : packet_left;
  wire [10:0] step = (step_a < remain_small) ? step_a : remain_small;
  wire step_desc_full = (remain_q[23:11] == 13'd0) & (remain_q[10:0] == step);
  wire step_packet_end = (packet_left == step);

  // Kept places of packets left open by rings that wait for software
  reg [OUT_P2-1:0] kept_valid_q;
  reg [10:0] kept_off_q[0:OUT_P2-1];
  reg [10:0] kept_left_q[0:OUT_P2-1];
  reg kept_short_q[0:OUT_P2-1];
  reg [OUT_P2-1:0] kept_drop_q;
  reg dropping_q;
  reg drop_send_q;
  reg [OUT_IDX_W-1:0] kept_drop_index;
  wire drained;
  wire keep;
  // Hold takes off between packets until a dropped kept packet is released
  wire drop_waiting = |kept_drop_q;
  wire kept_drop_start = (issue_state_q == ISSUE_IDLE) & drained & ~dropping_q & drop_waiting;

  wire take = (issue_state_q == ISSUE_IDLE) & desc_valid & ~stop & ~dropping_q &
      ~(drop_waiting & ~packet_open_q);

  // Descriptors put aside while their ring waits for the host
  reg [OUT_P2-1:0] park_valid_q;
  reg [55:0] park_addr_high_q[0:OUT_P2-1];
  reg [7:0] park_addr_low_q[0:OUT_P2-1];
  reg [23:0] park_remain_q[0:OUT_P2-1];
  reg [23:0] park_bytes_q[0:OUT_P2-1];
  reg park_ecc_q[0:OUT_P2-1];
  wire [OUT_IDX_W-1:0] take_index = desc_ep[OUT_IDX_W-1:0];
  wire [OUT_IDX_W-1:0] park_index = ep_q[OUT_IDX_W-1:0];
  wire resume = take & park_valid_q[take_index];
  wire kept_take = take & kept_valid_q[take_index];
  wire park;
  wire open_state = (issue_state_q == ISSUE_OPEN);
  wire zlp_push = open_state & ~stop & ~packet_open_q & packet_ready & (avail_len == 11'd0) &
      both_room;
  wire marker_push = open_state & stop & both_room;
  wire drop_push = (issue_state_q == ISSUE_IDLE) & abort_ep & packet_open_q & seg_room;
  wire kept_drop_push = drop_send_q & seg_room;
  // Only an error stops a packet being issued, so abort_ep stays off this path
  wire void_push = open_state & ~error_stop & packet_open_q & void_now & both_room;
  wire send_push = (issue_state_q == ISSUE_SEND) & ~stop & ~void_now & both_room & data_req_ready;

  wire [8:0] step_end = {1'b0, addr_low_q} + step_q;
  // Only the beat count of the span is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] beat_span = {6'd0, addr_low_q[2:0]} + step_q + 9'd7;
  /* verilator lint_on UNUSEDSIGNAL */

  wire release_fire;

  // Keep the next 256-byte page ready in two halves, because a send never
  // follows the previous page crossing in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_low_inc_q <= 29'd0;
      addr_top_inc_q <= 28'd0;
    end else begin
      addr_low_inc_q <= {1'b0, addr_high_q[27:0]} + 29'd1;
      addr_top_inc_q <= addr_high_q[55:28] + 28'd1;
    end
  end

  wire [55:0] addr_high_next = {
    addr_low_inc_q[28] ? addr_top_inc_q : addr_high_q[55:28], addr_low_inc_q[27:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_state_q <= ISSUE_IDLE;
      ep_q <= 4'd0;
      addr_high_q <= 56'd0;
      addr_low_q <= 8'd0;
      remain_q <= 24'd0;
      packet_open_q <= 1'b0;
      packet_off_q <= 11'd0;
      packet_left_q <= 11'd0;
      packet_short_q <= 1'b0;
      release_pending_q <= 1'b0;
      holdoff_q <= 2'd0;
      step_q <= 9'd0;
      step_packet_end_q <= 1'b0;
      step_desc_end_q <= 1'b0;
      step_code_q <= 4'd0;
    end else begin
      // Let the buffer update its flags after a release
      if (release_fire) begin
        release_pending_q <= 1'b0;
        holdoff_q <= 2'd2;
      end else if (holdoff_q != 2'd0) begin
        holdoff_q <= holdoff_q - 2'd1;
      end

      // Pick up a kept packet at the take of its next descriptor
      if (kept_take) begin
        packet_open_q  <= 1'b1;
        packet_off_q   <= kept_off_q[take_index];
        packet_left_q  <= kept_left_q[take_index];
        packet_short_q <= kept_short_q[take_index];
      end

      // Release the rest of a kept packet that was dropped
      if (kept_drop_start) ep_q <= {{(4 - OUT_IDX_W) {1'b0}}, kept_drop_index};
      if (kept_drop_push) release_pending_q <= 1'b1;

      case (issue_state_q)
        ISSUE_IDLE: begin
          if (keep) begin
            packet_open_q <= 1'b0;
          end else if (drop_push) begin
            packet_open_q <= 1'b0;
            release_pending_q <= 1'b1;
          end else if (resume) begin
            ep_q <= desc_ep;
            addr_high_q <= park_addr_high_q[take_index];
            addr_low_q <= park_addr_low_q[take_index];
            remain_q <= park_remain_q[take_index];
            issue_state_q <= ISSUE_OPEN;
          end else if (take) begin
            ep_q <= desc_ep;
            addr_high_q <= desc_addr[63:8];
            addr_low_q <= desc_addr[7:0];
            remain_q <= desc_len;
            issue_state_q <= ISSUE_OPEN;
          end
        end
        ISSUE_OPEN: begin
          if (park) begin
            issue_state_q <= ISSUE_IDLE;
          end else if (stop) begin
            if (both_room) begin
              issue_state_q <= ISSUE_IDLE;
              if (packet_open_q) begin
                packet_open_q <= 1'b0;
                release_pending_q <= 1'b1;
              end
            end
          end else if (packet_open_q && void_now) begin
            if (both_room) begin
              packet_open_q <= 1'b0;
              release_pending_q <= 1'b1;
            end
          end else if (packet_open_q) begin
            issue_state_q <= ISSUE_CALC;
          end else if (zlp_push) begin
            release_pending_q <= 1'b1;
            issue_state_q <= ISSUE_IDLE;
          end else if (packet_ready && avail_len != 11'd0) begin
            packet_open_q  <= 1'b1;
            packet_off_q   <= 11'd0;
            packet_left_q  <= avail_len;
            packet_short_q <= (avail_len < max_packet);
            issue_state_q  <= ISSUE_CALC;
          end
        end
        ISSUE_CALC: begin
          step_q <= step[8:0];
          step_packet_end_q <= step_packet_end;
          step_desc_end_q <= step_desc_full | (step_packet_end & packet_short_q);
          step_code_q <= step_desc_full ? CODE_SUCCESS : CODE_SHORT;
          issue_state_q <= ISSUE_SEND;
        end
        ISSUE_SEND: begin
          if (stop || void_now) begin
            issue_state_q <= ISSUE_OPEN;
          end else if (send_push) begin
            addr_low_q <= step_end[7:0];
            if (step_end[8]) addr_high_q <= addr_high_next;
            remain_q <= remain_q - {15'd0, step_q};
            packet_off_q <= packet_off_q + {2'b00, step_q};
            packet_left_q <= packet_left_q - {2'b00, step_q};
            if (step_packet_end_q) begin
              packet_open_q <= 1'b0;
              release_pending_q <= 1'b1;
            end
            if (step_desc_end_q) issue_state_q <= ISSUE_IDLE;
            else issue_state_q <= ISSUE_OPEN;
          end
        end
        default: issue_state_q <= ISSUE_IDLE;
      endcase
    end
  end

  // Records for the drain and response sides
  // A void packet ends in a record with neither a burst nor a descriptor end
  wire seg_push = send_push | zlp_push | (marker_push & packet_open_q) | drop_push | void_push |
      kept_drop_push;
  wire burst_push = send_push | zlp_push | marker_push | void_push;
  // Pick the record by the state, which allows a send only in the send step
  // and a void record only for an open packet with no error, to keep
  // abort_ep off the record data
  wire send_state = (issue_state_q == ISSUE_SEND);
  wire [SEG_W-1:0] seg_record = send_state ?
      {packet_off_q[9:0], step_q, addr_low_q[2:0], step_packet_end_q, burst_wr_q[2:0]} :
      {10'd0, 9'd0, 3'd0, 1'b1, burst_wr_q[2:0]};
  wire [BURST_W-1:0] burst_record = send_state ?
      {1'b1, step_desc_end_q, step_packet_end_q, step_code_q, step_q} :
      (zlp_push ? {1'b0, 1'b1, 1'b1, CODE_SHORT, 9'd0} :
      {1'b0, ~packet_open_q | error_stop, 1'b0, CODE_ABORTED, 9'd0});

  always @(posedge clk) begin
    if (seg_push) seg_q[seg_wr_q[2:0]] <= seg_record;
    if (burst_push) burst_q[burst_wr_q[2:0]] <= burst_record;
  end

  assign desc_take = take;
  assign data_req_valid = (issue_state_q == ISSUE_SEND) & ~stop & ~void_now & both_room;
  assign data_req_addr = {addr_high_q, addr_low_q[7:3], 3'b000};
  assign data_req_beats = beat_span[8:3];

  // ---------------------------------------------------------------------
  // Drain side: slot reads in order, then the release
  // ---------------------------------------------------------------------

  reg drain_active_q;
  reg [6:0] drain_word_q;
  reg [6:0] drain_last_q;
  reg [8:0] drain_left_q;
  reg [2:0] drain_lo_q;
  reg [2:0] drain_pad_q;
  reg drain_release_q;
  reg [2:0] drain_slot_q;
  reg drain_has_data_q;
  reg [3:0] reads_q;

  reg [META_W-1:0] meta_q[0:READS_MAX-1];
  reg [2:0] meta_slot_q[0:READS_MAX-1];
  reg [PTR_W-1:0] meta_wr_q;
  reg [PTR_W-1:0] meta_rd_q;
  reg [63:0] data_q[0:READS_MAX-1];
  reg [META_W-1:0] data_meta_q[0:READS_MAX-1];
  reg [PTR_W-1:0] data_wr_q;
  reg [PTR_W-1:0] data_rd_q;

  wire [SEG_W-1:0] seg_head = seg_q[seg_rd_q[2:0]];
  wire [9:0] seg_off = seg_head[SEG_W-1-:10];
  wire [8:0] seg_bytes = seg_head[15:7];
  // Only the word index of the last byte is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] seg_end = seg_off + {1'b0, seg_bytes} - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads in flight plus data held never exceed the return buffer
  wire [PTR_W-1:0] data_used = data_wr_q - data_rd_q;
  wire read_credit = ({1'b0, reads_q} + {1'b0, data_used}) < READS_MAX[PTR_W:0];
  wire drain_read = drain_active_q & drain_has_data_q & read_credit;
  wire drain_release = drain_active_q & ~drain_has_data_q & drain_release_q;
  assign dob_valid = (drain_read | drain_release) & ~void_now;
  assign dob_release = ~drain_has_data_q;
  assign dob_ep = ep_q;
  assign dob_word = drain_word_q;
  // Issue a void read only with no buffer read in flight, so its zero word
  // returns in order and never beside a word from the buffer
  wire read_fire = drain_read & (void_now ? (reads_q == 4'd0) : dob_ready);
  assign release_fire = drain_release & (void_now | dob_ready);

  reg void_return_q;
  wire rdata_valid = dob_rdata_valid | void_return_q;
  wire [63:0] rdata = void_return_q ? 64'd0 : dob_rdata;
  wire rdata_err = dob_rdata_err & ~void_return_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      void_q <= 1'b0;
      void_return_q <= 1'b0;
    end else begin
      void_return_q <= read_fire & void_now;
      if (release_fire) void_q <= 1'b0;
      else if (void_now) void_q <= 1'b1;
    end
  end

  wire [3:0] word_room = 4'd8 - {1'b0, drain_lo_q};
  wire [3:0] word_count = ({5'd0, word_room} < drain_left_q) ? word_room : drain_left_q[3:0];
  wire word_last = (drain_word_q == drain_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_word_q <= 7'd0;
      drain_last_q <= 7'd0;
      drain_left_q <= 9'd0;
      drain_lo_q <= 3'd0;
      drain_pad_q <= 3'd0;
      drain_release_q <= 1'b0;
      drain_slot_q <= 3'd0;
      drain_has_data_q <= 1'b0;
      seg_wr_q <= {PTR_W{1'b0}};
      seg_rd_q <= {PTR_W{1'b0}};
      reads_q <= 4'd0;
      meta_wr_q <= {PTR_W{1'b0}};
      meta_rd_q <= {PTR_W{1'b0}};
      data_wr_q <= {PTR_W{1'b0}};
    end else begin
      if (seg_push) seg_wr_q <= seg_wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};

      if (!drain_active_q) begin
        if (!seg_empty) begin
          seg_rd_q <= seg_rd_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
          drain_active_q <= 1'b1;
          drain_word_q <= seg_off[9:3];
          drain_last_q <= seg_end[9:3];
          drain_left_q <= seg_bytes;
          drain_lo_q <= seg_off[2:0];
          drain_pad_q <= seg_head[6:4];
          drain_release_q <= seg_head[3];
          drain_slot_q <= seg_head[2:0];
          drain_has_data_q <= (seg_bytes != 9'd0);
        end
      end else if (read_fire) begin
        drain_word_q <= drain_word_q + 7'd1;
        drain_left_q <= drain_left_q - {5'd0, word_count};
        drain_lo_q   <= 3'd0;
        drain_pad_q  <= 3'd0;
        if (word_last) begin
          drain_has_data_q <= 1'b0;
          if (!drain_release_q) drain_active_q <= 1'b0;
        end
      end else if (release_fire) begin
        drain_active_q <= 1'b0;
      end

      // Track reads and their data
      if (read_fire && !rdata_valid) reads_q <= reads_q + 4'd1;
      else if (!read_fire && rdata_valid) reads_q <= reads_q - 4'd1;
      if (read_fire) meta_wr_q <= meta_wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (rdata_valid) begin
        meta_rd_q <= meta_rd_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
        data_wr_q <= data_wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Word record: void, first lane, bytes, pad lanes, flush
  always @(posedge clk) begin
    if (read_fire) begin
      meta_q[meta_wr_q[2:0]] <= {void_now, drain_lo_q, word_count, drain_pad_q, word_last};
      meta_slot_q[meta_wr_q[2:0]] <= drain_slot_q;
    end
    if (rdata_valid) begin
      data_q[data_wr_q[2:0]] <= rdata;
      data_meta_q[data_wr_q[2:0]] <= meta_q[meta_rd_q[2:0]];
    end
  end

  // Mark the burst of a word with an uncorrectable error
  wire [2:0] return_slot = meta_slot_q[meta_rd_q[2:0]];

  // ---------------------------------------------------------------------
  // Packing into write beats
  // ---------------------------------------------------------------------

  wire align_in_ready;
  wire align_busy;
  wire data_ready = (data_wr_q != data_rd_q);

  // Move the oldest word into a register ahead of the packer, to keep the
  // return buffer's multiplexer off the packer's shifts
  reg head_valid_q;
  reg [63:0] head_data_q;
  reg [META_W-1:0] head_meta_q;
  wire head_take = head_valid_q & align_in_ready;
  wire data_pop = data_ready & (~head_valid_q | head_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_data_q  <= 64'd0;
      head_meta_q  <= {META_W{1'b0}};
    end else begin
      if (data_pop) begin
        head_data_q <= data_q[data_rd_q[2:0]];
        head_meta_q <= data_meta_q[data_rd_q[2:0]];
      end
      head_valid_q <= data_pop | (head_valid_q & ~head_take);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_rd_q <= {PTR_W{1'b0}};
    else if (data_pop) data_rd_q <= data_rd_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
  end

  az_dma_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(head_valid_q),
      .in_ready(align_in_ready),
      .in_data(head_data_q),
      .in_lo(head_meta_q[10:8]),
      .in_count(head_meta_q[7:4]),
      .in_pad(head_meta_q[3:1]),
      .in_flush(head_meta_q[0]),
      .in_void(head_meta_q[11]),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data(wd_data),
      .out_mask(wd_strb),
      .clear(1'b0),
      .busy(align_busy),
      .load(1'b0),
      .load_data(64'd0),
      .load_count(4'd0),
      .held_data(),
      .held_count()
  );

  // ---------------------------------------------------------------------
  // Response side: completions in burst order
  // ---------------------------------------------------------------------

  reg [23:0] desc_bytes_q;
  reg [23:0] packet_base_q;
  reg resumed_q;
  reg desc_ecc_q;
  reg error_report_q;
  reg [3:0] done_code_q[0:3];
  reg [23:0] done_len_q[0:3];
  reg [2:0] done_wr_q;
  reg [2:0] done_rd_q;

  // Keep the oldest burst record in a register, taking a record that lands in
  // an empty queue straight from its push
  reg [BURST_W-1:0] burst_head_q;
  wire [BURST_W-1:0] burst_head = burst_head_q;
  wire head_burst = burst_head[BURST_W-1];
  wire head_desc_end = burst_head[BURST_W-2];
  wire head_packet_end = burst_head[13];
  wire [3:0] head_code = burst_head[12:9];
  wire [8:0] head_bytes = burst_head[8:0];
  wire head_ecc = burst_ecc_q[burst_rd_q[2:0]];
  // Count a void packet from its start, leaving out the bursts already counted
  wire head_void = head_burst ? burst_void_q[burst_rd_q[2:0]] : ~head_desc_end;

  // Hold write responses for the burst records
  // A response that arrives while a record without a burst retires waits
  // here for the next burst record, because the B channel is never stalled.
  // Four entries cover the four writes that can be outstanding.
  localparam integer HELD_DEPTH = 4;
  localparam integer HELD_PTR_W = 2;
  reg [HELD_PTR_W:0] held_count_q;
  reg [HELD_PTR_W-1:0] held_wr_q;
  reg [HELD_PTR_W-1:0] held_rd_q;
  reg [HELD_DEPTH-1:0] held_err_q;
  wire held_any = (held_count_q != {(HELD_PTR_W + 1) {1'b0}});
  wire resp_present = resp_valid | held_any;
  wire resp_taken_err = held_any ? held_err_q[held_rd_q] : resp_err;

  wire burst_pop = ~burst_empty & (head_burst ? resp_present : 1'b1);
  wire resp_take = burst_pop & head_burst;
  wire held_push = resp_valid & (held_any | ~resp_take);
  wire held_pop = resp_take & held_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= {(HELD_PTR_W + 1) {1'b0}};
      held_wr_q <= {HELD_PTR_W{1'b0}};
      held_rd_q <= {HELD_PTR_W{1'b0}};
      held_err_q <= {HELD_DEPTH{1'b0}};
    end else begin
      if (held_push && !held_pop) held_count_q <= held_count_q + {{HELD_PTR_W{1'b0}}, 1'b1};
      else if (!held_push && held_pop) held_count_q <= held_count_q - {{HELD_PTR_W{1'b0}}, 1'b1};
      if (held_push) begin
        held_err_q[held_wr_q] <= resp_err;
        held_wr_q <= held_wr_q + {{(HELD_PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (held_pop) held_rd_q <= held_rd_q + {{(HELD_PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [PTR_W-1:0] burst_rd_next = burst_rd_q + {{(PTR_W - 1) {1'b0}}, burst_pop};

  always @(posedge clk) begin
    burst_head_q <= (burst_push && burst_wr_q == burst_rd_next) ? burst_record :
        burst_q[burst_rd_next[2:0]];
  end
  wire head_error = head_burst & resp_taken_err;
  wire desc_ecc = desc_ecc_q | head_ecc;

  reg [3:0] final_code;
  always @(*) begin
    if (head_error && !error_q) final_code = CODE_AXI_ERROR;
    else if (error_report_q) final_code = CODE_AXI_ERROR;
    else if (error_q || ecc_stop_q) final_code = CODE_ABORTED;
    else if (head_code == CODE_ABORTED || head_void) final_code = CODE_ABORTED;
    else if (desc_ecc) final_code = CODE_DATA_ERROR;
    else final_code = head_code;
  end
  wire [23:0] final_len = head_void ? packet_base_q :
      desc_bytes_q + ((head_error || !head_burst) ? 24'd0 : {15'd0, head_bytes});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_wr_q <= {PTR_W{1'b0}};
      burst_rd_q <= {PTR_W{1'b0}};
      burst_ecc_q <= {SEG_DEPTH{1'b0}};
      burst_void_q <= {SEG_DEPTH{1'b0}};
      desc_bytes_q <= 24'd0;
      packet_base_q <= 24'd0;
      resumed_q <= 1'b0;
      desc_ecc_q <= 1'b0;
      error_q <= 1'b0;
      error_report_q <= 1'b0;
      ecc_stop_q <= 1'b0;
      done_wr_q <= 3'd0;
      done_rd_q <= 3'd0;
      for (scan = 0; scan < 4; scan = scan + 1) begin
        done_code_q[scan] <= 4'd0;
        done_len_q[scan]  <= 24'd0;
      end
    end else begin
      if (burst_push) begin
        burst_wr_q <= burst_wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
        burst_ecc_q[burst_wr_q[2:0]] <= 1'b0;
        burst_void_q[burst_wr_q[2:0]] <= 1'b0;
      end
      if (rdata_valid && rdata_err) burst_ecc_q[return_slot] <= 1'b1;
      if (read_fire && void_now) burst_void_q[drain_slot_q] <= 1'b1;

      // Take the base of a resumed descriptor from its count a cycle later,
      // to keep the park table's multiplexer off it. No record pops so soon.
      resumed_q <= resume;
      if (resumed_q) packet_base_q <= desc_bytes_q;

      if (burst_pop) begin
        burst_rd_q <= burst_rd_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
        if (head_error && !error_q) begin
          error_q <= 1'b1;
          error_report_q <= 1'b1;
        end
        if (head_desc_end) begin
          done_code_q[done_wr_q[1:0]] <= final_code;
          done_len_q[done_wr_q[1:0]] <= final_len;
          done_wr_q <= done_wr_q + 3'd1;
          desc_bytes_q <= 24'd0;
          packet_base_q <= 24'd0;
          desc_ecc_q <= 1'b0;
          if (final_code == CODE_AXI_ERROR) error_report_q <= 1'b0;
          if (final_code == CODE_DATA_ERROR) ecc_stop_q <= 1'b1;
        end else begin
          desc_bytes_q <= final_len;
          if (head_packet_end && !head_void) packet_base_q <= final_len;
          desc_ecc_q <= desc_ecc;
        end
      end

      if (done_valid && done_ready) done_rd_q <= done_rd_q + 3'd1;
      if (release_ep) begin
        error_q <= 1'b0;
        ecc_stop_q <= 1'b0;
      end

      // Continue a parked descriptor from its own count
      if (park) begin
        desc_bytes_q  <= 24'd0;
        packet_base_q <= 24'd0;
        desc_ecc_q    <= 1'b0;
      end else if (resume) begin
        desc_bytes_q <= park_bytes_q[take_index];
        desc_ecc_q   <= park_ecc_q[take_index];
      end
    end
  end

  assign done_valid = (done_wr_q != done_rd_q);
  assign done_code  = done_code_q[done_rd_q[1:0]];
  assign done_len   = done_len_q[done_rd_q[1:0]];

  wire settled = ~release_pending_q & seg_empty & ~drain_active_q & (reads_q == 4'd0) &
      ~data_ready & ~head_valid_q & ~align_busy & burst_empty & ~done_valid;
  assign drained = ~packet_open_q & settled;

  // A packet whose descriptors are all complete is kept when its ring leaves
  // the channel, so the channel sees a boundary there
  wire keepable = (issue_state_q == ISSUE_IDLE) & packet_open_q & settled & ~stop & ~void_now &
      ~dropping_q;
  assign boundary = ((issue_state_q == ISSUE_IDLE) & drained) | keepable;
  assign keep = release_ep & keepable;

  // A descriptor that waits for the host between packets can be parked
  assign parkable = (issue_state_q == ISSUE_OPEN) & drained & ~stop & ~avail_all[ep_q];
  assign park = release_ep & parkable;

  // Pick a dropped kept packet to release
  integer drop_ep;
  always @(*) begin
    kept_drop_index = {OUT_IDX_W{1'b0}};
    for (drop_ep = OUT_N - 1; drop_ep >= 0; drop_ep = drop_ep - 1) begin
      if (kept_drop_q[drop_ep]) kept_drop_index = drop_ep[OUT_IDX_W-1:0];
    end
  end

  // Kept places, dropped by an abort of their ring or a halt before the take
  // A kept packet of an enabled endpoint is released from the buffer, while a
  // disable has emptied the endpoint already.
  wire [OUT_IDX_W-1:0] chan_index = desc_ep[OUT_IDX_W-1:0];
  wire kept_halt = abort_ep & (issue_state_q == ISSUE_IDLE) & kept_valid_q[chan_index];
  integer kept_ep;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= {OUT_P2{1'b0}};
      kept_drop_q  <= {OUT_P2{1'b0}};
      dropping_q   <= 1'b0;
      drop_send_q  <= 1'b0;
      ep_fresh_q   <= 1'b0;
    end else begin
      ep_fresh_q <= kept_take;
      for (kept_ep = 0; kept_ep < OUT_N; kept_ep = kept_ep + 1) begin
        if (abort_ring[kept_ep] || (kept_halt && chan_index == kept_ep[OUT_IDX_W-1:0])) begin
          kept_valid_q[kept_ep] <= 1'b0;
          if (((kept_valid_q[kept_ep] && !(kept_take && take_index == kept_ep[OUT_IDX_W-1:0])) ||
               (keep && park_index == kept_ep[OUT_IDX_W-1:0])) && cfg_all[32*kept_ep]) begin
            kept_drop_q[kept_ep] <= 1'b1;
          end
        end else if (kept_take && take_index == kept_ep[OUT_IDX_W-1:0]) begin
          kept_valid_q[kept_ep] <= 1'b0;
        end else if (keep && park_index == kept_ep[OUT_IDX_W-1:0]) begin
          kept_valid_q[kept_ep] <= 1'b1;
        end
        if (kept_drop_start && kept_drop_index == kept_ep[OUT_IDX_W-1:0]) begin
          kept_drop_q[kept_ep] <= 1'b0;
        end
      end
      if (kept_drop_start) begin
        dropping_q  <= 1'b1;
        drop_send_q <= 1'b1;
      end else if (kept_drop_push) begin
        drop_send_q <= 1'b0;
      end else if (dropping_q && !drop_send_q && release_fire) begin
        dropping_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (keep) begin
      kept_off_q[park_index]   <= packet_off_q;
      kept_left_q[park_index]  <= packet_left_q;
      kept_short_q[park_index] <= packet_short_q;
    end
  end

  integer park_ep;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= {OUT_P2{1'b0}};
    end else begin
      for (park_ep = 0; park_ep < OUT_N; park_ep = park_ep + 1) begin
        if (abort_ring[park_ep] || (resume && take_index == park_ep[OUT_IDX_W-1:0])) begin
          park_valid_q[park_ep] <= 1'b0;
        end else if (park && park_index == park_ep[OUT_IDX_W-1:0]) begin
          park_valid_q[park_ep] <= 1'b1;
        end
      end
    end
  end

  assign parked = park_valid_q[OUT_N-1:0];
  assign park_query_len = park_bytes_q[park_query_ep[OUT_IDX_W-1:0]];

  always @(posedge clk) begin
    if (park) begin
      park_addr_high_q[park_index] <= addr_high_q;
      park_addr_low_q[park_index] <= addr_low_q;
      park_remain_q[park_index] <= remain_q;
      park_bytes_q[park_index] <= desc_bytes_q;
      park_ecc_q[park_index] <= desc_ecc_q;
    end
  end

endmodule
