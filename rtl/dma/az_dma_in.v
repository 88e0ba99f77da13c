// IN data mover

module az_dma_in #(
    parameter integer IN_EPS     = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_cfg,

    // Descriptors from the ring unit
    input wire desc_valid,
    output wire desc_take,
    input wire [3:0] desc_ep,
    input wire [63:0] desc_addr,
    input wire [23:0] desc_len,
    input wire [23:0] desc_skip,
    input wire desc_eot,
    input wire abort_ep,
    input wire release_ep,
    input wire [IN_EPS:0] abort_ring,

    // Completions, in the order descriptors were taken
    output wire done_valid,
    input wire done_ready,
    output wire [3:0] done_code,
    output wire [23:0] done_len,
    output wire boundary,
    output wire parkable,
    output wire waiting,
    output wire [23:0] moved,

    // Buffer reads
    output wire data_req_valid,
    input wire data_req_ready,
    output wire [AXI_ADDR_W-1:0] data_req_addr,
    output wire [5:0] data_req_beats,
    input wire rd_valid,
    output wire rd_ready,
    input wire [63:0] rd_data,
    input wire rd_last,
    input wire rd_err,

    // IN buffer fill
    input wire [IN_EPS:0] epb_in_space,
    output wire dib_valid,
    input wire dib_ready,
    output wire dib_commit,
    output wire [3:0] dib_ep,
    output wire [6:0] dib_word,
    output wire [63:0] dib_data,
    output wire [10:0] dib_len,
    output wire dib_eot
);

  // Shared constant tables, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "az_packet.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] CODE_SUCCESS = 4'd1;
  localparam [3:0] CODE_ABORTED = 4'd3;
  localparam [3:0] CODE_AXI_ERROR = 4'd5;
  localparam [10:0] MAX_PACKET_LIMIT = 11'd1024;

  // Issue steps
  localparam [1:0] ISSUE_IDLE = 2'd0;
  localparam [1:0] ISSUE_CALC = 2'd1;
  localparam [1:0] ISSUE_SEND = 2'd2;
  localparam [1:0] ISSUE_ZLP = 2'd3;

  // Return steps
  localparam [1:0] RETURN_IDLE = 2'd0;
  localparam [1:0] RETURN_DATA = 2'd1;
  localparam [1:0] RETURN_END = 2'd2;

  // Burst records between issue and return
  localparam integer INFO_DEPTH = 8;
  localparam integer INFO_PTR_W = 4;
  localparam integer INFO_W = 9 + 3 + 1 + 1 + 11 + 1 + 1;
  localparam integer INFO_PACKET_END = 14;

  localparam integer IN_N = IN_EPS + 1;
  localparam integer IN_IDX_W = (IN_N > 1) ? $clog2(IN_N) : 1;
  // Parked places are read by an endpoint number, so they have a power-of-two count
  localparam integer IN_P2 = 1 << IN_IDX_W;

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
  reg eot_q;
  reg iso_q;
  reg packet_open_q;
  reg [10:0] packet_remain_q;
  reg [10:0] packet_bytes_q;
  reg packet_pending_q;
  reg [1:0] holdoff_q;
  reg [23:0] skip_q;
  reg [1:0] skip_step_q;
  reg skip_carry_q;

  reg [8:0] step_q;
  reg desc_end_q;
  reg packet_end_q;
  reg packet_eot_q;
  reg zlp_next_q;

  reg [INFO_W-1:0] info_q[0:INFO_DEPTH-1];
  reg [INFO_PTR_W-1:0] info_wr_q;
  reg [INFO_PTR_W-1:0] info_rd_q;

  reg error_q;
  wire stop = abort_ep | error_q;

  // Packets put aside when the channel leaves a ring inside a packet
  reg [IN_P2-1:0] park_valid_q;
  reg [10:0] park_remain_q[0:IN_P2-1];
  reg [10:0] park_bytes_q[0:IN_P2-1];
  reg [6:0] park_word_q[0:IN_P2-1];
  reg [55:0] park_hold_q[0:IN_P2-1];
  reg [2:0] park_count_q[0:IN_P2-1];
  wire [IN_IDX_W-1:0] take_index = desc_ep[IN_IDX_W-1:0];
  wire [IN_IDX_W-1:0] park_index = ep_q[IN_IDX_W-1:0];

  wire [INFO_PTR_W-1:0] info_used = info_wr_q - info_rd_q;
  wire info_room = (info_used < INFO_DEPTH[INFO_PTR_W-1:0]);
  wire info_empty = (info_wr_q == info_rd_q);

  // Maximum packet size of the endpoint, 1,024 when zero or larger
  wire [32*16-1:0] cfg_all = {{(32 * (15 - IN_EPS)) {1'b0}}, reg_ep_in_cfg};
  wire [10:0] cfg_max_packet = cfg_all[32*ep_q+3+:11];
  wire [10:0] max_packet = (cfg_max_packet == 11'd0 || cfg_max_packet > MAX_PACKET_LIMIT) ?
      MAX_PACKET_LIMIT : cfg_max_packet;

  // Burst size: to the next 256-byte boundary, the packet end or the buffer end
  // Compare the three limits side by side rather than through a chain of minimums.
  // The page room is kept in a register beside the address, never below 1.
  reg [8:0] page_room_q;
  wire [10:0] page_room = {2'b00, page_room_q};
  wire [10:0] remain_small = (remain_q[23:11] != 13'd0) ? 11'd2047 : remain_q[10:0];
  wire page_below_packet = page_room <= packet_remain_q;
  wire page_below_remain = page_room <= remain_small;
  wire packet_below_remain = packet_remain_q <= remain_small;
  // The page room caps the step at 256, so only its low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] step = (page_below_packet && page_below_remain) ? page_room :
      (packet_below_remain ? packet_remain_q : remain_small);
  /* verilator lint_on UNUSEDSIGNAL */
  wire step_desc_end = (remain_q[23:11] == 13'd0) & (remain_small <= page_room) &
      (remain_small <= packet_remain_q);
  wire step_packet_full = (packet_remain_q <= page_room) & packet_below_remain;
  wire step_nonzero = (packet_remain_q != 11'd0) & (remain_small != 11'd0);
  wire [8:0] page_room_left = page_room_q - step_q;

  wire [15:0] space_all = {{(15 - IN_EPS) {1'b0}}, epb_in_space};
  wire packet_space = space_all[ep_q] & ~packet_pending_q & (holdoff_q == 2'd0);
  wire send_data = (issue_state_q == ISSUE_SEND) & (step_q != 9'd0);
  wire send_ok = info_room & (~send_data | data_req_ready);
  wire send_push = (issue_state_q == ISSUE_SEND) & send_ok & ~stop;
  wire zlp_push = (issue_state_q == ISSUE_ZLP) & info_room & ~stop & packet_space;
  wire marker_push = ((issue_state_q == ISSUE_CALC) || (issue_state_q == ISSUE_ZLP)) & stop &
      info_room;
  // Take a descriptor only when it can start a packet
  // A descriptor held for a full endpoint would keep the channel from the
  // other IN rings, so it is left with the channel until a fill slot is free.
  wire take_space = space_all[desc_ep] & ~packet_pending_q & (holdoff_q == 2'd0);
  wire take_ready = packet_open_q | park_valid_q[take_index] | take_space;
  wire take = (issue_state_q == ISSUE_IDLE) & desc_valid & ~stop & take_ready;
  wire resume = take & park_valid_q[take_index];

  wire [8:0] step_end = {1'b0, addr_low_q} + step_q;
  // Only the beat count of the span is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] beat_span = {6'd0, addr_low_q[2:0]} + step_q + 9'd7;
  /* verilator lint_on UNUSEDSIGNAL */

  wire return_commit;
  wire return_drop_packet;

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
      page_room_q <= 9'd256;
      remain_q <= 24'd0;
      eot_q <= 1'b0;
      iso_q <= 1'b0;
      packet_open_q <= 1'b0;
      packet_remain_q <= 11'd0;
      packet_bytes_q <= 11'd0;
      packet_pending_q <= 1'b0;
      holdoff_q <= 2'd0;
      skip_q <= 24'd0;
      skip_step_q <= 2'd0;
      skip_carry_q <= 1'b0;
      step_q <= 9'd0;
      desc_end_q <= 1'b0;
      packet_end_q <= 1'b0;
      packet_eot_q <= 1'b0;
      zlp_next_q <= 1'b0;
    end else begin
      // Let the buffer update its space flag after a commit
      if (return_commit || return_drop_packet) begin
        packet_pending_q <= 1'b0;
        holdoff_q <= 2'd2;
      end else if (holdoff_q != 2'd0) begin
        holdoff_q <= holdoff_q - 2'd1;
      end

      case (issue_state_q)
        ISSUE_IDLE: begin
          if (take) begin
            ep_q <= desc_ep;
            addr_high_q <= desc_addr[63:8];
            addr_low_q <= desc_addr[7:0];
            page_room_q <= 9'd256 - {1'b0, desc_addr[7:0]};
            remain_q <= desc_len - desc_skip;
            skip_q <= desc_skip;
            skip_step_q <= (desc_skip != 24'd0) ? 2'd2 : 2'd0;
            eot_q <= desc_eot;
            iso_q <= cfg_all[32*desc_ep+CFG_TYPE_LSB+:2] == EPTYPE_ISO;
            issue_state_q <= ISSUE_CALC;
          end
          if (resume) begin
            packet_open_q   <= 1'b1;
            packet_remain_q <= park_remain_q[take_index];
            packet_bytes_q  <= park_bytes_q[take_index];
          end
        end
        ISSUE_CALC: begin
          if (stop) begin
            if (info_room) issue_state_q <= ISSUE_IDLE;
            skip_step_q <= 2'd0;
          end else if (skip_step_q == 2'd2) begin
            // Move the address past the bytes that a rewound stream already sent, low half first
            {skip_carry_q, addr_high_q[23:0], addr_low_q} <=
                {1'b0, addr_high_q[23:0], addr_low_q} + {9'd0, skip_q};
            skip_step_q <= 2'd1;
          end else if (skip_step_q == 2'd1) begin
            if (skip_carry_q) addr_high_q[55:24] <= addr_high_q[55:24] + 32'd1;
            page_room_q <= 9'd256 - {1'b0, addr_low_q};
            skip_step_q <= 2'd0;
          end else if (!packet_open_q) begin
            if (packet_space) begin
              packet_open_q   <= 1'b1;
              packet_remain_q <= max_packet;
              packet_bytes_q  <= 11'd0;
            end
          end else begin
            // An isochronous descriptor is one packet, with no zero-length packet after it
            step_q <= step[8:0];
            desc_end_q <= step_desc_end & ~(eot_q & ~iso_q & step_packet_full & step_nonzero);
            packet_end_q <= step_packet_full | (step_desc_end & (eot_q | iso_q));
            packet_eot_q <= step_desc_end & eot_q & ~step_packet_full;
            zlp_next_q <= step_desc_end & eot_q & ~iso_q & step_packet_full & step_nonzero;
            issue_state_q <= ISSUE_SEND;
          end
        end
        ISSUE_SEND: begin
          if (stop) begin
            issue_state_q <= ISSUE_CALC;
          end else if (send_ok) begin
            addr_low_q <= step_end[7:0];
            page_room_q <= (page_room_left == 9'd0) ? 9'd256 : page_room_left;
            if (step_end[8]) addr_high_q <= addr_high_next;
            remain_q <= remain_q - {15'd0, step_q};
            packet_remain_q <= packet_remain_q - {2'b00, step_q};
            packet_bytes_q <= packet_bytes_q + {2'b00, step_q};
            if (packet_end_q) begin
              packet_open_q <= 1'b0;
              packet_pending_q <= 1'b1;
            end
            if (desc_end_q) issue_state_q <= ISSUE_IDLE;
            else if (zlp_next_q) issue_state_q <= ISSUE_ZLP;
            else issue_state_q <= ISSUE_CALC;
          end
        end
        ISSUE_ZLP: begin
          if (marker_push) begin
            issue_state_q <= ISSUE_IDLE;
          end else if (zlp_push) begin
            packet_pending_q <= 1'b1;
            packet_bytes_q <= 11'd0;
            issue_state_q <= ISSUE_IDLE;
          end
        end
        default: issue_state_q <= ISSUE_IDLE;
      endcase

      // Start afresh for the next ring, the open packet being parked or dropped
      if (release_ep) begin
        packet_open_q  <= 1'b0;
        packet_bytes_q <= 11'd0;
      end

      // Hand a descriptor that waits for a fill slot back to the channel
      if (release_ep && waiting) issue_state_q <= ISSUE_IDLE;
    end
  end


  // Burst record: step, first byte, packet end, EOT, packet length, descriptor end, marker
  wire [10:0] packet_len_after = packet_bytes_q + {2'b00, step_q};
  wire [INFO_W-1:0] send_info = {
    step_q, addr_low_q[2:0], packet_end_q, packet_eot_q, packet_len_after, desc_end_q, 1'b0
  };
  wire [INFO_W-1:0] zlp_info = {9'd0, 3'd0, 1'b1, 1'b1, 11'd0, 1'b1, 1'b0};
  wire [INFO_W-1:0] marker_info = {9'd0, 3'd0, 1'b0, 1'b0, 11'd0, 1'b1, 1'b1};
  wire info_push = send_push | zlp_push | marker_push;

  always @(posedge clk) begin
    if (info_push) begin
      info_q[info_wr_q[2:0]] <= marker_push ? marker_info : (zlp_push ? zlp_info : send_info);
    end
  end

  assign desc_take = take;
  assign data_req_valid = send_data & info_room & ~stop;
  assign data_req_addr = {addr_high_q, addr_low_q[7:3], 3'b000};
  assign data_req_beats = beat_span[8:3];

  // ---------------------------------------------------------------------
  // Return side
  // ---------------------------------------------------------------------

  reg [1:0] return_state_q;
  reg [8:0] ret_remain_q;
  reg [2:0] ret_lo_q;
  reg ret_first_q;
  reg ret_packet_end_q;
  reg ret_packet_eot_q;
  reg [10:0] ret_packet_len_q;
  reg ret_desc_end_q;
  reg ret_marker_q;
  reg ret_committed_q;
  reg [23:0] desc_bytes_q;
  reg bytes_carry_q;
  reg [6:0] word_q;
  reg discard_q;
  reg error_report_q;
  reg ret_flush_q;
  reg commit_held_q;

  wire [INFO_W-1:0] info_head = info_q[info_rd_q[2:0]];
  wire align_in_ready;
  wire align_out_valid;
  wire [63:0] align_out_data;
  wire align_busy;
  wire [63:0] align_held_data;
  wire [3:0] align_held_count;
  // IN slots take whole words, so the byte mask is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] align_out_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  wire discard = discard_q | stop;
  wire [2:0] beat_lo = ret_first_q ? ret_lo_q : 3'd0;
  wire [3:0] beat_room = 4'd8 - {1'b0, beat_lo};
  wire [3:0] beat_count = ({5'd0, beat_room} < ret_remain_q) ? beat_room : ret_remain_q[3:0];
  wire in_data_state = (return_state_q == RETURN_DATA);
  wire beat_take = in_data_state & rd_valid & rd_ready;

  assign rd_ready = in_data_state & (discard | align_in_ready);

  wire end_state = (return_state_q == RETURN_END);
  wire flush_take = end_state & ret_flush_q & ~discard & align_in_ready;
  wire flush_wait = ret_flush_q & ~discard;
  wire commit_needed = ret_packet_end_q & ~ret_committed_q & (~discard | commit_held_q);
  wire commit_send = end_state & commit_needed & ~align_busy & ~flush_wait;
  wire commit_fire = commit_send & dib_ready;
  wire completion_wait = end_state & ret_desc_end_q & ~commit_needed & ~align_busy & ~flush_wait &
      ~bytes_carry_q;
  wire end_done = end_state & ~align_busy & ~commit_needed & ~flush_wait & ~bytes_carry_q &
      (~ret_desc_end_q | done_ready);

  assign return_commit = commit_fire;
  assign return_drop_packet = end_done & ret_packet_end_q & discard & ~ret_committed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_state_q <= RETURN_IDLE;
      info_wr_q <= {INFO_PTR_W{1'b0}};
      info_rd_q <= {INFO_PTR_W{1'b0}};
      ret_remain_q <= 9'd0;
      ret_lo_q <= 3'd0;
      ret_first_q <= 1'b0;
      ret_packet_end_q <= 1'b0;
      ret_packet_eot_q <= 1'b0;
      ret_packet_len_q <= 11'd0;
      ret_desc_end_q <= 1'b0;
      ret_marker_q <= 1'b0;
      ret_committed_q <= 1'b0;
      desc_bytes_q <= 24'd0;
      bytes_carry_q <= 1'b0;
      word_q <= 7'd0;
      discard_q <= 1'b0;
      error_q <= 1'b0;
      error_report_q <= 1'b0;
      ret_flush_q <= 1'b0;
      commit_held_q <= 1'b0;
    end else begin
      if (info_push) info_wr_q <= info_wr_q + {{(INFO_PTR_W - 1) {1'b0}}, 1'b1};
      if (bytes_carry_q) begin
        desc_bytes_q[23:8] <= desc_bytes_q[23:8] + 16'd1;
        bytes_carry_q <= 1'b0;
      end

      case (return_state_q)
        RETURN_IDLE: begin
          if (!info_empty) begin
            info_rd_q <= info_rd_q + {{(INFO_PTR_W - 1) {1'b0}}, 1'b1};
            {ret_remain_q, ret_lo_q, ret_packet_end_q, ret_packet_eot_q, ret_packet_len_q,
             ret_desc_end_q, ret_marker_q} <= info_head;
            ret_first_q <= 1'b1;
            ret_committed_q <= 1'b0;
            ret_flush_q <= info_head[INFO_PACKET_END] & (info_head[INFO_W-1-:9] == 9'd0);
            return_state_q <= (info_head[INFO_W-1-:9] != 9'd0) ? RETURN_DATA : RETURN_END;
          end
        end
        RETURN_DATA: begin
          if (beat_take) begin
            ret_first_q  <= 1'b0;
            ret_remain_q <= ret_remain_q - {5'd0, beat_count};
            // Add the beat to the low byte and carry into the rest a cycle later
            if (!discard)
              {bytes_carry_q, desc_bytes_q[7:0]} <= {1'b0, desc_bytes_q[7:0]} + {5'd0, beat_count};
            if (rd_err && !error_q) begin
              error_q <= 1'b1;
              error_report_q <= 1'b1;
            end
            if (rd_last) return_state_q <= RETURN_END;
          end
        end
        RETURN_END: begin
          if (commit_fire) ret_committed_q <= 1'b1;
          if (flush_take) ret_flush_q <= 1'b0;
          if (end_done) begin
            return_state_q <= RETURN_IDLE;
            if (ret_desc_end_q) begin
              desc_bytes_q   <= 24'd0;
              error_report_q <= 1'b0;
            end
          end
        end
        default: return_state_q <= RETURN_IDLE;
      endcase

      // Count words into the fill slot
      if (dib_valid && dib_ready) word_q <= dib_commit ? 7'd0 : word_q + 7'd1;
      if (release_ep) word_q <= 7'd0;
      if (resume) word_q <= park_word_q[take_index];

      // Hold an offered commit through an abort
      commit_held_q <= commit_send & ~dib_ready;

      if (release_ep && waiting) desc_bytes_q <= 24'd0;

      if (stop) discard_q <= 1'b1;
      if (release_ep) begin
        discard_q <= 1'b0;
        error_q   <= 1'b0;
      end
    end
  end

  az_dma_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid((in_data_state & rd_valid & ~discard) | flush_take),
      .in_ready(align_in_ready),
      .in_data(rd_data),
      .in_lo(beat_lo),
      .in_count(flush_take ? 4'd0 : beat_count),
      .in_pad(3'd0),
      .in_flush(flush_take | (rd_last & ret_packet_end_q)),
      .in_void(1'b0),
      .out_valid(align_out_valid),
      .out_ready(dib_ready & ~commit_send),
      .out_data(align_out_data),
      .out_mask(align_out_mask),
      .clear(discard | release_ep),
      .busy(align_busy),
      .load(resume),
      .load_data({8'd0, park_hold_q[take_index]}),
      .load_count({1'b0, park_count_q[take_index]}),
      .held_data(align_held_data),
      .held_count(align_held_count)
  );

  // Data words first, then the commit
  assign dib_valid = commit_send | align_out_valid;
  assign dib_commit = commit_send;
  assign dib_ep = ep_q;
  assign dib_word = word_q;
  assign dib_data = align_out_data;
  assign dib_len = ret_packet_len_q;
  assign dib_eot = ret_packet_eot_q;

  // Completion of the oldest taken descriptor
  assign done_valid = completion_wait;
  assign done_code = error_report_q ? CODE_AXI_ERROR : ((discard | ret_marker_q) ? CODE_ABORTED :
      CODE_SUCCESS);
  assign done_len = desc_bytes_q;

  wire park = release_ep & packet_open_q & ~discard;
  // The packer holds at most seven bytes between packets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] held_data_all = align_held_data;
  wire [3:0] held_count_all = align_held_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Park and resume the place in a packet
  integer park_ep;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= {IN_P2{1'b0}};
    end else begin
      for (park_ep = 0; park_ep < IN_N; park_ep = park_ep + 1) begin
        if (abort_ring[park_ep] || (resume && take_index == park_ep[IN_IDX_W-1:0])) begin
          park_valid_q[park_ep] <= 1'b0;
        end else if (park && park_index == park_ep[IN_IDX_W-1:0]) begin
          park_valid_q[park_ep] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (park) begin
      park_remain_q[park_index] <= packet_remain_q;
      park_bytes_q[park_index]  <= packet_bytes_q;
      park_word_q[park_index]   <= word_q;
      park_hold_q[park_index]   <= held_data_all[55:0];
      park_count_q[park_index]  <= held_count_all[2:0];
    end
  end

  // A packet can be parked between descriptors, once every burst has returned
  assign parkable = (issue_state_q == ISSUE_IDLE) & info_empty & (return_state_q == RETURN_IDLE) &
      ~stop & ~discard_q & packet_open_q & ~packet_pending_q & ~align_busy;

  // A started descriptor can be handed back between two of its packets, or before its
  // zero-length packet with all its bytes moved, while its endpoint has no free fill slot.
  // Isochronous rings keep it.
  assign waiting = ((issue_state_q == ISSUE_CALC) | (issue_state_q == ISSUE_ZLP)) &
      (skip_step_q == 2'd0) & ~packet_open_q &
      ~packet_pending_q & (holdoff_q == 2'd0) & ~space_all[ep_q] & info_empty &
      (return_state_q == RETURN_IDLE) & ~stop & ~discard_q & ~align_busy & ~bytes_carry_q &
      ~iso_q;
  assign moved = skip_q + desc_bytes_q;

  assign boundary = (issue_state_q == ISSUE_IDLE) & info_empty & (return_state_q == RETURN_IDLE) &
      (stop | (~packet_open_q & ~packet_pending_q));

endmodule
