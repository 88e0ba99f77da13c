// Descriptor channel

module az_dma_desc_chan #(
    parameter integer CHANNEL    = 0,
    parameter integer IN_EPS     = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    // Ring state of every ring, ring r = {OUT, endpoint}
    // Only the channel's own slices are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    input wire [32*32-1:0] ring_size_all,
    input wire [64*32-1:0] ring_base_all,
    input wire [31:0] ring_wants,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [16*32-1:0] producer_all,
    input wire [16*32-1:0] dequeue_all,
    input wire [31:0] ring_ready,
    input wire [31:0] ring_hold,
    input wire [15:0] stream_full,
    input wire [31:0] abort_ring,
    input wire [31:0] ring_retiring,
    input wire [31:0] halted,
    input wire [15:0] iso_in,

    // Engine of this channel
    input wire engine_take,
    input wire engine_done_valid,
    input wire [3:0] engine_done_code,
    input wire [23:0] engine_done_len,
    input wire engine_boundary,
    input wire engine_parkable,
    input wire engine_waiting,
    output wire desc_valid,
    output wire [63:0] desc_addr,
    output wire [23:0] desc_len,
    output wire desc_eot,
    output wire abort,
    output wire release_ep,
    output wire park,
    output wire park_ioc,

    // Descriptor fetches
    output wire fetch_valid,
    input wire fetch_take,
    output wire [AXI_ADDR_W-1:0] fetch_addr,
    output wire [5:0] fetch_beats,
    input wire fetch_rd_valid,
    input wire [63:0] fetch_rd_data,
    input wire fetch_rd_last,
    input wire fetch_rd_err,
    input wire fetch_rd_tag,
    output wire fetch_error,
    output wire fetch_error_oldest,

    // Completions
    output wire done_valid,
    input wire done_take,
    output wire [63:0] done_addr,
    output wire [3:0] done_code,
    output wire [23:0] done_len,
    output wire done_ioc,
    output wire desc_error,
    output wire [15:0] dequeue_next,

    // Channel state
    output wire active,
    output wire [3:0] ep,
    output wire inflight
);

  // Shared constant tables, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "az_packet.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUEUE = 4;
  localparam integer PTR_W = 3;
  localparam [0:0] SIDE = (CHANNEL != 0) ? 1'b1 : 1'b0;
  localparam [3:0] CODE_DESC_ERROR = 4'd6;

  // Fetch steps
  localparam [2:0] FETCH_IDLE = 3'd0;
  localparam [2:0] FETCH_INDEX = 3'd1;
  localparam [2:0] FETCH_ADDR = 3'd2;
  localparam [2:0] FETCH_ISSUE = 3'd3;
  localparam [2:0] FETCH_WAIT = 3'd4;

  integer scan;

  reg active_q;
  reg [3:0] ep_q;
  reg flushing_q;
  reg abort_q;
  reg [2:0] fetch_state_q;
  reg [15:0] fetch_index_q;
  reg [15:0] slot_index_q;
  reg [15:0] pending_q;
  reg [16:0] to_end_q;
  reg [16:0] low_sum_q;
  reg [AXI_ADDR_W-1:0] fetch_addr_q;
  reg [2:0] fetch_count_q;
  reg [3:0] fetch_beat_q;
  reg fetch_err_q;
  reg turn_q;
  reg [3:0] last_ep_q;

  reg [63:0] entry_addr[0:QUEUE-1];
  reg [23:0] entry_len[0:QUEUE-1];
  reg [QUEUE-1:0] entry_eot;
  reg [QUEUE-1:0] entry_ioc;
  reg [QUEUE-1:0] entry_bad;
  reg [59:0] entry_desc[0:QUEUE-1];
  reg [PTR_W-1:0] wr_q;
  reg [PTR_W-1:0] take_q;
  reg [PTR_W-1:0] done_q;

  // Stop a stream IN ring after the take of its descriptor with EOT, until the stream is held
  // for its unload or rewind. A handed-back descriptor with EOT is let through to be taken again.
  reg [15:0] fence_q;
  reg [15:0] fence_resume_q;
  wire [15:0] fence_block = fence_q & ~fence_resume_q;
  wire fence_here = fence_block[ep_q];

  wire [4:0] ring_id = {SIDE, ep_q};
  wire [15:0] ring_wants_side = ring_wants[16*CHANNEL+:16] & ~fence_block;
  wire hold_here = ring_hold[ring_id] | fence_here;
  wire [4:0] log2_size = ring_size_all[32*ring_id+:5];
  wire [15:0] ring_mask = (log2_size >= 5'd16) ? 16'hFFFF : ((16'd1 << log2_size) - 16'd1);
  // Ring bases are 16-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] base = ring_base_all[64*ring_id+:64];
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the ring's geometry, so the fetch arithmetic starts from flops
  reg [15:0] ring_mask_q;
  reg [59:0] base_q;
  reg [43:0] base_page_next_q;
  reg settled_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q <= 16'd0;
      base_q <= 60'd0;
      base_page_next_q <= 44'd0;
      settled_q <= 1'b0;
    end else begin
      ring_mask_q <= ring_mask;
      base_q <= base[63:4];
      base_page_next_q <= base_q[59:16] + 44'd1;
      settled_q <= active_q;
    end
  end

  // Pick the next endpoint after the last one served
  reg [3:0] next_ep;
  reg next_found;
  reg [3:0] rotate;
  always @(*) begin
    next_ep = 4'd0;
    next_found = 1'b0;
    for (scan = 16; scan >= 1; scan = scan - 1) begin
      rotate = last_ep_q + scan[3:0];
      if (ring_wants_side[rotate]) begin
        next_ep = rotate;
        next_found = 1'b1;
      end
    end
  end
  wire others_want = |(ring_wants_side & ~(16'd1 << ep_q));

  // Queue occupancy
  wire [PTR_W-1:0] used = wr_q - done_q;
  wire [PTR_W-1:0] free = QUEUE[PTR_W-1:0] - used;
  wire untaken = (take_q != wr_q);
  assign inflight = (done_q != take_q);
  wire [1:0] head = take_q[1:0];
  wire [1:0] oldest = done_q[1:0];
  wire head_bad = untaken & entry_bad[head];

  // Fetch group size: up to four, within the ring, the 4 KB page and free entries
  wire [16:0] page_room = 17'd256 - {9'd0, low_sum_q[7:0]};
  reg [2:0] group;
  always @(*) begin
    group = 3'd4;
    if (pending_q < {13'd0, group}) group = pending_q[2:0];
    if (to_end_q < {14'd0, group}) group = to_end_q[2:0];
    if (page_room < {14'd0, group}) group = page_room[2:0];
    if (free < group) group = free;
  end

  wire fetch_allowed = active_q & settled_q & ~flushing_q & ~abort_q & ~hold_here &
        ~(turn_q & others_want & engine_boundary) &
        (fetch_index_q != producer_all[16*ring_id+:16]) & (free != {PTR_W{1'b0}});
  wire beat_here = fetch_rd_valid & (fetch_rd_tag == SIDE);
  wire beat_odd = fetch_beat_q[0];
  wire [23:0] beat_len = fetch_rd_data[23:0];
  wire beat_eot = fetch_rd_data[25];
  wire write_entry = beat_here & beat_odd & ~fetch_err_q & ~fetch_rd_err & ~flushing_q & ~abort_q;

  // An isochronous IN descriptor must fit in one packet
  wire [32*16-1:0] in_cfg_all = {{(32 * (15 - IN_EPS)) {1'b0}}, reg_ep_in_cfg};
  wire [10:0] cfg_max_packet = in_cfg_all[32*ep_q+CFG_MAXP_LSB+:CFG_MAXP_W];
  wire [10:0] max_packet = (cfg_max_packet == 11'd0 || cfg_max_packet > 11'd1024) ?
        11'd1024 : cfg_max_packet;
  wire beat_too_long = (CHANNEL == 0) & iso_in[ep_q] & (beat_len > {13'd0, max_packet});

  // Reject a stream IN descriptor without EOT below an eighth of a packet
  wire stream_here = (CHANNEL == 0) & in_cfg_all[32*ep_q+CFG_STREAMS_BIT] &
        (in_cfg_all[32*ep_q+CFG_TYPE_LSB+:2] == EPTYPE_BULK);
  wire [10:0] stream_least = {3'd0, max_packet[10:3]} + {10'd0, max_packet[2:0] != 3'd0};
  wire beat_too_short = stream_here & ~beat_eot & (beat_len < {13'd0, stream_least});

  // Release the endpoint when nothing is left in flight
  wire quiet = (fetch_state_q == FETCH_IDLE) & ~inflight;
  wire drained = quiet & ~untaken;
  wire waiting_head = untaken & ~head_bad & ~(ring_ready[ring_id] & ~fence_here);
  wire fetched_all = settled_q & (fetch_index_q == producer_all[16*ring_id+:16]);
  // An IN ring that waits for software leaves the channel even inside a
  // packet, and an OUT ring that waits for the host leaves it to a ring
  // with a packet, handing its descriptor in progress back to be fetched again.
  wire waiting_software = drained & fetched_all;
  wire park_in = (CHANNEL == 0) & engine_parkable & waiting_software;
  wire park_out = (CHANNEL == 1) & engine_parkable &
        (others_want | ring_hold[ring_id]) & (fetch_state_q == FETCH_IDLE);
  // Hand a started IN descriptor back at a packet boundary when its endpoint has
  // no free fill slot and other IN rings have work. It is fetched again later
  // and resumes past the bytes it has moved.
  wire park_wait = (CHANNEL == 0) & engine_waiting & others_want & (fetch_state_q == FETCH_IDLE);
  // Set aside the packet of a stream IN ring at its limit of unacknowledged descriptors
  // when other IN rings have work. Its untaken descriptors are fetched again.
  wire park_full = (CHANNEL == 0) & engine_parkable & quiet & stream_full[ep_q] & others_want;
  // A release sets the write pointer back to the take pointer, so no take of
  // the head may meet it. The head of a ring handed over is withheld from the
  // engine, and a held ring waits while a bad head is completed here.
  wire hand_over = engine_boundary & quiet & waiting_head & others_want;
  wire self_complete = head_bad & ~inflight & active_q & ~flushing_q & ~abort_q;
  wire release_now = active_q & ((engine_boundary & (
        ((flushing_q | abort_q) & quiet) |
        (drained & (fetched_all | (turn_q & others_want))) |
        (quiet & hold_here & ~self_complete))) |
        hand_over |
        ((park_in | park_out | park_full | park_wait) & ~flushing_q & ~abort_q));

  // Stop the engine for a halted OUT ring with nothing in flight, so it drops
  // the ring's packet left open between descriptors or kept for it. The flop
  // stays on in the cycle after the release, which drops a place kept at the
  // release itself.
  reg out_halt_drop_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_halt_drop_q <= 1'b0;
    else out_halt_drop_q <= (CHANNEL == 1) & active_q & flushing_q & quiet;
  end

  // Fence stream IN rings, and clear the fence once the stream module holds the ring for
  // another reason than its limit of held completions
  wire [15:0] stream_held = ring_hold[16*CHANNEL+:16] & ~stream_full;
  wire fence_set = engine_take & entry_eot[head] & stream_here;
  integer fence_ep;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 16'd0;
      fence_resume_q <= 16'd0;
    end else begin
      if (fence_set) fence_q[ep_q] <= 1'b1;
      if (fence_set) fence_resume_q[ep_q] <= 1'b0;
      if (release_now && park_wait && fence_q[ep_q]) fence_resume_q[ep_q] <= 1'b1;
      for (fence_ep = 0; fence_ep < 16; fence_ep = fence_ep + 1) begin
        if (stream_held[fence_ep]) begin
          fence_q[fence_ep] <= 1'b0;
          fence_resume_q[fence_ep] <= 1'b0;
        end
        if (abort_ring[16*CHANNEL+fence_ep] || halted[16*CHANNEL+fence_ep]) begin
          fence_resume_q[fence_ep] <= 1'b0;
        end
      end
    end
  end

  // Drop the partly filled packet of an IN ring that stops on an error between
  // descriptors, because the engine reaches no packet boundary by itself
  reg drop_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (!active_q || release_now) begin
      drop_q <= 1'b0;
    end else if ((CHANNEL == 0) && flushing_q && engine_parkable) begin
      drop_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ep_q <= 4'd0;
      flushing_q <= 1'b0;
      abort_q <= 1'b0;
      fetch_state_q <= FETCH_IDLE;
      fetch_index_q <= 16'd0;
      slot_index_q <= 16'd0;
      pending_q <= 16'd0;
      to_end_q <= 17'd0;
      low_sum_q <= 17'd0;
      fetch_addr_q <= {AXI_ADDR_W{1'b0}};
      fetch_count_q <= 3'd0;
      fetch_beat_q <= 4'd0;
      fetch_err_q <= 1'b0;
      turn_q <= 1'b0;
      last_ep_q <= 4'd15;
      wr_q <= {PTR_W{1'b0}};
      take_q <= {PTR_W{1'b0}};
      done_q <= {PTR_W{1'b0}};
      entry_eot <= {QUEUE{1'b0}};
      entry_ioc <= {QUEUE{1'b0}};
      entry_bad <= {QUEUE{1'b0}};
    end else begin
      // Activate an endpoint
      if (!active_q) begin
        if (next_found) begin
          active_q <= 1'b1;
          ep_q <= next_ep;
          last_ep_q <= next_ep;
          turn_q <= 1'b0;
        end
      end else if (release_now) begin
        active_q <= 1'b0;
        flushing_q <= 1'b0;
        abort_q <= 1'b0;
        wr_q <= (park_out | park_wait) ? done_q : take_q;
        if (park_out || park_wait) take_q <= done_q;
      end

      // Start at the ring's dequeue index
      // The index is read in the first active cycle, off the ring pick, and
      // nothing reads it before the ring has settled.
      if (active_q && !settled_q) fetch_index_q <= dequeue_all[16*ring_id+:16];

      // Stop the ring on abort or halt
      // A ring released in this cycle has left, and its abort or halt is handled
      // outside the channel, so no flag is carried to the next ring.
      if (active_q && !release_now && (abort_ring[ring_id] || ring_retiring[ring_id])) begin
        abort_q <= 1'b1;
      end
      if (active_q && !release_now && (halted[ring_id] || fetch_error || desc_error)) begin
        flushing_q <= 1'b1;
      end
      if ((flushing_q || abort_q) && !inflight && fetch_state_q == FETCH_IDLE) wr_q <= take_q;

      // Fetch a group of descriptors
      case (fetch_state_q)
        FETCH_IDLE: begin
          // Start no fetch as the ring leaves, or its entries would land in the next ring's queue
          if (fetch_allowed && !release_now) begin
            slot_index_q <= fetch_index_q & ring_mask_q;
            pending_q <= producer_all[16*ring_id+:16] - fetch_index_q;
            fetch_state_q <= FETCH_INDEX;
          end
        end
        FETCH_INDEX: begin
          low_sum_q <= {1'b0, base_q[15:0]} + {1'b0, slot_index_q};
          to_end_q <= {1'b0, ring_mask_q} - {1'b0, slot_index_q} + 17'd1;
          fetch_state_q <= FETCH_ADDR;
        end
        FETCH_ADDR: begin
          fetch_addr_q <= {low_sum_q[16] ? base_page_next_q : base_q[59:16], low_sum_q[15:0], 4'd0};
          fetch_count_q <= group;
          fetch_state_q <= (group == 3'd0 || flushing_q || abort_q) ? FETCH_IDLE : FETCH_ISSUE;
        end
        FETCH_ISSUE: begin
          if (fetch_take) begin
            fetch_state_q <= FETCH_WAIT;
            fetch_beat_q <= 4'd0;
            fetch_err_q <= 1'b0;
            turn_q <= 1'b1;
          end
        end
        FETCH_WAIT: begin
          if (beat_here) begin
            fetch_beat_q <= fetch_beat_q + 4'd1;
            if (fetch_rd_err) fetch_err_q <= 1'b1;
            if (fetch_rd_last) fetch_state_q <= FETCH_IDLE;
          end
        end
        default: fetch_state_q <= FETCH_IDLE;
      endcase

      // Store a descriptor from its two beats
      if (write_entry) begin
        entry_eot[wr_q[1:0]] <= beat_eot;
        entry_ioc[wr_q[1:0]] <= fetch_rd_data[24];
        entry_bad[wr_q[1:0]] <= ((beat_len == 24'd0) & ~(beat_eot & (CHANNEL == 0))) |
              beat_too_long | beat_too_short;
        wr_q <= wr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
        fetch_index_q <= fetch_index_q + 16'd1;
      end

      if (engine_take || (head_bad && !inflight && done_take)) begin
        take_q <= take_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (done_take) done_q <= done_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Entry payload
  always @(posedge clk) begin
    if (beat_here && !beat_odd) entry_addr[wr_q[1:0]] <= fetch_rd_data;
    if (write_entry) begin
      entry_len[wr_q[1:0]] <= beat_len;
      entry_desc[wr_q[1:0]] <= {
        fetch_addr_q[63:12], fetch_addr_q[11:4] + {5'd0, fetch_beat_q[3:1]}
      };
    end
  end

  // Completion of the oldest entry, by the engine or here for a bad descriptor
  wire [3:0] completion_code = self_complete ? CODE_DESC_ERROR : engine_done_code;
  assign done_valid = (inflight & engine_done_valid) | self_complete;
  assign done_addr = {entry_desc[oldest], 4'b1000};
  assign done_code = completion_code;
  assign done_len = self_complete ? 24'd0 : engine_done_len;
  assign done_ioc = entry_ioc[oldest];
  assign fetch_error = beat_here & fetch_rd_err & ~fetch_err_q;
  // With no entry open the failed beat is of the descriptor at the ring's dequeue index
  assign fetch_error_oldest = fetch_error & (wr_q == done_q);
  assign desc_error = self_complete & done_take;

  assign active = active_q;
  assign ep = ep_q;
  assign fetch_valid = (fetch_state_q == FETCH_ISSUE);
  assign fetch_addr = fetch_addr_q;
  assign fetch_beats = {2'b00, fetch_count_q, 1'b0};
  assign desc_valid = active_q & untaken & ~head_bad & ~flushing_q & ~abort_q &
        ~halted[ring_id] & ~hold_here & ~hand_over;
  assign desc_addr = entry_addr[head];
  assign desc_len = entry_len[head];
  assign desc_eot = entry_eot[head];
  assign abort = abort_q | drop_q | out_halt_drop_q;
  assign release_ep = release_now;
  assign park = release_now & (park_out | park_wait);
  assign park_ioc = entry_ioc[oldest];
  assign dequeue_next = dequeue_all[16*ring_id+:16] + 16'd1;

endmodule
