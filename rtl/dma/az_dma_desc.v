// Descriptor rings

module az_dma_desc #(
    parameter integer IN_EPS     = 15,
    parameter integer OUT_EPS    = 15,
    parameter integer AXI_ADDR_W = 64,
    parameter integer WB_TAG_W   = 6
) (
    input wire clk,
    input wire rst_n,

    // Endpoint configuration
    input wire [ 32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_cfg,
    input wire [ 32*(IN_EPS+1)-1:0] reg_ep_in_ring_size,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_ring_size,
    input wire [ 64*(IN_EPS+1)-1:0] reg_ep_in_ring_base,
    input wire [64*(OUT_EPS+1)-1:0] reg_ep_out_ring_base,

    // Doorbells and endpoint commands
    input wire reg_doorbell_valid,
    input wire reg_doorbell_in,
    input wire [3:0] reg_doorbell_ep,
    // The SETUP tag is checked by the registers and stream IDs are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] reg_doorbell_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire reg_ep_cmd_valid,
    input wire reg_ep_cmd_in,
    input wire [3:0] reg_ep_cmd_ep,
    input wire [4:0] reg_ep_cmd_bits,

    // A new SETUP ends the control transfer of the EP0 rings
    input wire ctl_setup_valid,

    // Link events that abort every endpoint
    input wire brg_ev_hot_reset,
    input wire brg_ev_warm_reset,
    input wire brg_ev_link_down,

    // Endpoint buffer state
    input wire [ IN_EPS:0] epb_in_space,
    input wire [OUT_EPS:0] epb_out_avail,

    // Stream rings: hold, index load and clear, context errors and ring state
    input wire [31:0] ring_hold,
    input wire ring_load_valid,
    input wire [4:0] ring_load_id,
    input wire [15:0] ring_load_producer,
    input wire [15:0] ring_load_consumer,
    input wire [23:0] ring_load_offset,
    input wire [15:0] ring_rewind,
    input wire ring_clear_valid,
    input wire [4:0] ring_clear_id,
    input wire [31:0] ring_error,
    input wire [OUT_EPS:0] ring_close,
    output wire [31:0] ring_closing,
    output wire [31:0] ring_idle,
    output wire [31:0] ring_empty,

    // Restart point of each IN stream ring, and the acknowledgements and commits that move it
    input wire prot_in_ack_valid,
    input wire [3:0] prot_in_ack_ep,
    input wire [4:0] prot_in_ack_release,
    input wire in_commit,
    input wire [3:0] in_commit_ep,
    output wire [24*(IN_EPS+1)-1:0] dma_in_restart,
    output wire [IN_EPS:0] dst_in_rewind_ok,

    // Status to the registers
    output wire [16*(IN_EPS+1)-1:0] dma_ep_in_consumer,
    output wire [16*(OUT_EPS+1)-1:0] dma_ep_out_consumer,
    output wire [4*(IN_EPS+1)-1:0] dma_ep_in_halt,
    output wire [4*(OUT_EPS+1)-1:0] dma_ep_out_halt,
    output wire [IN_EPS:0] dma_ep_in_done,
    output wire [OUT_EPS:0] dma_ep_out_done,
    output wire [2:0] dma_err_axi,
    output wire [31:0] dma_err_axi_detail,
    output wire dma_err_desc,
    output wire [31:0] dma_err_desc_detail,

    // Descriptor fetch reads
    output wire fetch_req_valid,
    input wire fetch_req_ready,
    output wire [AXI_ADDR_W-1:0] fetch_req_addr,
    output wire [5:0] fetch_req_beats,
    output wire fetch_req_tag,
    input wire fetch_rd_valid,
    input wire [63:0] fetch_rd_data,
    input wire fetch_rd_last,
    input wire fetch_rd_err,
    input wire fetch_rd_tag,

    // Status write-backs
    output wire wb_req_valid,
    input wire wb_req_ready,
    output wire [AXI_ADDR_W-1:0] wb_req_addr,
    output wire [63:0] wb_req_data,
    output wire [7:0] wb_req_strb,
    output wire [WB_TAG_W-1:0] wb_req_tag,
    input wire wb_resp_valid,
    input wire wb_resp_err,
    input wire [WB_TAG_W-1:0] wb_resp_tag,

    // IN engine
    output wire in_desc_valid,
    input wire in_desc_take,
    output wire [3:0] in_desc_ep,
    output wire [63:0] in_desc_addr,
    output wire [23:0] in_desc_len,
    output wire [23:0] in_desc_skip,
    output wire in_desc_eot,
    output wire in_abort,
    output wire in_release,
    output wire [IN_EPS:0] in_abort_ring,
    input wire in_done_valid,
    output wire in_done_ready,
    input wire [3:0] in_done_code,
    input wire [23:0] in_done_len,
    input wire in_boundary,
    input wire in_parkable,
    input wire in_waiting,
    input wire [23:0] in_moved,

    // OUT engine
    output wire out_desc_valid,
    input wire out_desc_take,
    output wire [3:0] out_desc_ep,
    output wire [63:0] out_desc_addr,
    output wire [23:0] out_desc_len,
    output wire out_desc_eot,
    output wire out_abort,
    output wire out_release,
    output wire [OUT_EPS:0] out_abort_ring,
    input wire out_done_valid,
    output wire out_done_ready,
    input wire [3:0] out_done_code,
    input wire [23:0] out_done_len,
    input wire out_boundary,
    input wire out_parkable,
    input wire [OUT_EPS:0] out_parked,
    output wire [3:0] out_park_query_ep,
    input wire [23:0] out_park_query_len,

    // Isochronous IN packets that left the buffer, and the flush of a ring's packets
    input wire epb_iso_done_valid,
    output wire dma_iso_done_ready,
    input wire [3:0] epb_iso_done_ep,
    input wire [10:0] epb_iso_done_len,
    input wire epb_iso_done_missed,
    output wire [IN_EPS:0] dma_iso_flush
);

  // Shared constant tables, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "az_packet.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RINGS = 32;

  localparam [4:0] CMD_ABORT = 5'b00001;
  localparam [4:0] CMD_CLEAR_HALT = 5'b00010;

  genvar ring;
  genvar channel;
  integer scan;

  // ---------------------------------------------------------------------
  // Per-ring state, ring r = {OUT, endpoint}
  // ---------------------------------------------------------------------

  wire [16*RINGS-1:0] producer_all;
  wire [16*RINGS-1:0] dequeue_all;
  wire [RINGS-1:0] halted_q;
  wire [RINGS-1:0] enabled_q;
  wire [RINGS-1:0] ring_pending;

  wire [RINGS-1:0] ring_present;
  wire [15:0] stream_full_hold;
  wire [15:0] rewind_waiting;
  // Hold a stream IN ring at its limit of unacknowledged descriptors
  wire [RINGS-1:0] chan_hold = ring_hold | {16'd0, stream_full_hold};
  wire [RINGS-1:0] ring_enabled;
  wire [RINGS-1:0] ring_ready;
  wire [31:0] ring_size_word[0:RINGS-1];
  wire [63:0] ring_base[0:RINGS-1];

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      localparam integer EP = ring % 16;
      localparam integer IS_OUT = ring / 16;
      if ((IS_OUT == 0 && EP <= IN_EPS) || (IS_OUT != 0 && EP <= OUT_EPS)) begin : g_present
        if (IS_OUT != 0) begin : g_out
          assign ring_enabled[ring] = reg_ep_out_cfg[32*EP];
          assign ring_size_word[ring] = reg_ep_out_ring_size[32*EP+:32];
          assign ring_base[ring] = reg_ep_out_ring_base[64*EP+:64];
          assign ring_ready[ring] = epb_out_avail[EP] & ~chan_hold[ring];
        end else begin : g_in
          assign ring_enabled[ring] = reg_ep_in_cfg[32*EP];
          assign ring_size_word[ring] = reg_ep_in_ring_size[32*EP+:32];
          assign ring_base[ring] = reg_ep_in_ring_base[64*EP+:64];
          // Take the fill space a cycle late, off the buffer's pointer arithmetic
          reg space_q;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) space_q <= 1'b0;
            else space_q <= epb_in_space[EP];
          end
          assign ring_ready[ring] = space_q & ~chan_hold[ring];
        end
        assign ring_present[ring] = 1'b1;
      end else begin : g_absent
        assign ring_enabled[ring] = 1'b0;
        assign ring_size_word[ring] = 32'd0;
        assign ring_base[ring] = 64'd0;
        assign ring_ready[ring] = 1'b0;
        assign ring_present[ring] = 1'b0;
      end
    end
  endgenerate

  // Abort requests per ring
  wire abort_all = brg_ev_hot_reset | brg_ev_warm_reset | brg_ev_link_down;
  wire [4:0] cmd_ring = {~reg_ep_cmd_in, reg_ep_cmd_ep};
  wire [4:0] doorbell_ring = {~reg_doorbell_in, reg_doorbell_ep};
  reg [RINGS-1:0] abort_request;
  reg [RINGS-1:0] abort_ring;
  reg [RINGS-1:0] clear_halt_ring;
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      abort_request[scan] = ring_present[scan] & (abort_all |
          (reg_ep_cmd_valid & (cmd_ring == scan[4:0]) & ((reg_ep_cmd_bits & CMD_ABORT) != 5'd0)) |
          (enabled_q[scan] & ~ring_enabled[scan]));
      // A new SETUP stops the EP0 rings like an abort but does not halt them
      abort_ring[scan] = abort_request[scan] | (ctl_setup_valid & (scan[3:0] == 4'd0));
      clear_halt_ring[scan] = reg_ep_cmd_valid & (cmd_ring == scan[4:0]) &
          ((reg_ep_cmd_bits & CMD_CLEAR_HALT) != 5'd0);
    end
  end

  // A write-back or fetch error stops the ring's descriptors in progress as an abort does
  reg [RINGS-1:0] error_stop_q;
  wire [1:0] chan_release;
  // A channel that lets its ring go in that cycle has nothing in progress, and an abort there
  // would stay set for the next ring
  wire [RINGS-1:0] error_stop_chan = error_stop_q &
      ~{{16{chan_release[1]}}, {16{chan_release[0]}}};

  wire [RINGS-1:0] ring_retiring;
  wire [RINGS-1:0] ring_wants = ring_pending & ring_enabled & ~halted_q & ~ring_retiring & ring_ready;

  // ---------------------------------------------------------------------
  // Channels, 0 serves IN rings and 1 OUT rings
  // ---------------------------------------------------------------------

  wire [1:0] chan_active;
  wire [3:0] chan_ep[0:1];
  wire [1:0] chan_fetch_valid;
  wire [AXI_ADDR_W-1:0] chan_fetch_addr[0:1];
  wire [5:0] chan_fetch_beats[0:1];
  wire [1:0] chan_done_valid;
  wire [63:0] chan_done_addr[0:1];
  wire [3:0] chan_done_code[0:1];
  wire [23:0] chan_done_len[0:1];
  wire [1:0] chan_done_ioc;
  wire [1:0] chan_done_take;
  wire [1:0] chan_fetch_error;
  // Only the OUT channel's bit is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] chan_fetch_error_oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] chan_desc_error;
  wire [1:0] chan_desc_valid;
  wire [63:0] chan_desc_addr[0:1];
  wire [23:0] chan_desc_len[0:1];
  wire [1:0] chan_desc_eot;
  wire [1:0] chan_abort;
  wire out_park;
  wire out_park_ioc;
  wire [15:0] chan_dequeue_next[0:1];

  wire [1:0] engine_take = {out_desc_take, in_desc_take};
  wire [1:0] engine_done_valid = {out_done_valid, in_done_valid};
  wire [3:0] engine_done_code[0:1];
  wire [23:0] engine_done_len[0:1];
  wire [1:0] engine_boundary = {out_boundary, in_boundary};
  wire [1:0] engine_parkable = {out_parkable, in_parkable};
  wire [1:0] engine_waiting = {1'b0, in_waiting};
  wire in_park;
  wire in_park_ioc;
  wire [15:0] in_parked;
  wire [15:0] in_handed_back;
  wire [15:0] in_park_busy;
  wire [23:0] in_park_query_len;
  wire [15:0] in_parked_done;
  wire [15:0] in_park_abort_q;
  wire [4:0] parked_ring_q;
  assign engine_done_code[0] = in_done_code;
  assign engine_done_code[1] = out_done_code;
  assign engine_done_len[1]  = out_done_len;

  // Isochronous IN rings hold a successful completion until its packet leaves
  // the buffer, and any other completion waits behind the held ones
  wire [15:0] iso_in;
  wire iso_hold;
  wire iso_wait;
  wire [15:0] fail_wait_q;
  wire [15:0] retire_iso_q;
  wire late_valid;
  wire late_take;
  wire [3:0] late_ep_q;
  wire [3:0] late_code_q;
  wire [23:0] late_len_q;
  wire late_ioc_q;
  wire late_stream_q;
  wire late_state_busy;
  wire [AXI_ADDR_W-1:0] late_addr_q;
  // A rewound IN stream ring drops the completions of its descriptors in progress unwritten
  wire [15:0] in_rewind_all = ring_rewind & {{(15 - IN_EPS) {1'b0}}, {(IN_EPS + 1) {1'b1}}};
  wire in_silent = chan_done_valid[0] & chan_active[0] & in_rewind_all[chan_ep[0]];
  wire [1:0] chan_done_req = chan_done_valid &
      {1'b1, ~iso_hold & ~iso_wait & ~in_silent};

  // Write-back port, IN first
  wire wb_pick_in = chan_done_req[0];
  wire wb_pick = wb_pick_in ? 1'b0 : 1'b1;
  assign chan_done_take[0] = iso_hold | in_silent | (chan_done_req[0] & wb_req_ready);
  assign chan_done_take[1] = chan_done_req[1] & ~chan_done_req[0] & wb_req_ready;

  // Fetch port, IN first
  wire fetch_pick = chan_fetch_valid[0] ? 1'b0 : 1'b1;
  wire [1:0] chan_fetch_take = {
    chan_fetch_valid[1] & ~chan_fetch_valid[0] & fetch_req_ready,
    chan_fetch_valid[0] & fetch_req_ready
  };

  // Flat copies of the ring geometry
  wire [32*RINGS-1:0] ring_size_all;
  wire [64*RINGS-1:0] ring_base_all;
  wire [1:0] chan_inflight;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_flat
      assign ring_size_all[32*ring+:32] = ring_size_word[ring];
      assign ring_base_all[64*ring+:64] = ring_base[ring];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Restart points of IN stream rings
  // ---------------------------------------------------------------------

  wire [23:0] skip_take;
  wire [23:0] skip_done;
  wire [15:0] stream_in;
  wire [15:0] stream_release;
  wire [24*16-1:0] stream_head_len;
  wire [15:0] stream_forget;
  wire [4*16-1:0] held_count_all;
  // A load offset that no descriptor took goes at the unload, a disable or a reset
  wire [15:0] in_skip_drop = (ring_clear_valid && !ring_clear_id[4] ? 16'd1 << ring_clear_id[3:0] :
      16'd0) | (ring_present[15:0] & ({16{abort_all}} | (enabled_q[15:0] & ~ring_enabled[15:0])));
  wire in_done_written = chan_done_req[0] & wb_req_ready;
  assign engine_done_len[0] = in_done_len + skip_done;
  // Any halt of a stream IN ring retires the held completions as aborted, unless a rewind
  // already drops them. The halt drops a kept packet, so their bytes may never be acknowledged.
  wire [15:0] in_halt_retire = stream_in & halted_q[15:0] & ~in_rewind_all;
  // A rewind requested before an abort forgets the held completions, so the abort retires none
  wire [IN_EPS:0] in_stop_retire = (abort_ring[IN_EPS:0] & ~in_rewind_all[IN_EPS:0]) |
      in_halt_retire[IN_EPS:0];

  az_dma_desc_restart #(
      .IN_EPS(IN_EPS)
  ) u_restart (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_in_cfg(reg_ep_in_cfg),
      .ring_load_valid(ring_load_valid),
      .ring_load_id(ring_load_id),
      .ring_load_offset(ring_load_offset),
      .ring_rewind(in_rewind_all),
      .in_abort_all(abort_ring[15:0]),
      .in_skip_drop(in_skip_drop),
      .in_fail_wait(fail_wait_q),
      .in_retire(retire_iso_q),
      .in_halt_retire(in_halt_retire),
      .in_park(in_park),
      .in_moved(in_moved),
      .in_parked(in_parked),
      .in_handed_back(in_handed_back),
      .in_park_busy(in_park_busy),
      .in_park_query_ep(parked_ring_q[3:0]),
      .in_park_query_len(in_park_query_len),
      .in_parked_done(in_parked_done),
      .prot_in_ack_valid(prot_in_ack_valid),
      .prot_in_ack_ep(prot_in_ack_ep),
      .prot_in_ack_release(prot_in_ack_release),
      .in_commit(in_commit),
      .in_commit_ep(in_commit_ep),
      .chan_active(chan_active[0]),
      .chan_ep(chan_ep[0]),
      .chan_done_len(chan_done_len[0]),
      .done_written(in_done_written),
      .done_pop(chan_done_take[0] & chan_inflight[0]),
      .in_desc_take(in_desc_take),
      .iso_hold(iso_hold),
      .late_take(late_take),
      .late_stream(late_stream_q),
      .late_ep_q(late_ep_q),
      .late_busy(late_state_busy),
      .skip_take(skip_take),
      .skip_done(skip_done),
      .stream_in(stream_in),
      .stream_release(stream_release),
      .stream_head_len(stream_head_len),
      .stream_forget(stream_forget),
      .held_count_all(held_count_all),
      .stream_full_hold(stream_full_hold),
      .rewind_waiting(rewind_waiting),
      .dma_in_restart(dma_in_restart),
      .dst_in_rewind_ok(dst_in_rewind_ok)
  );

  generate
    for (channel = 0; channel < 2; channel = channel + 1) begin : g_chan
      wire [3:0] done_code;
      wire [23:0] done_len;
      wire [AXI_ADDR_W-1:0] fetch_addr;
      wire [5:0] fetch_beats;
      wire [63:0] done_addr;
      wire [63:0] desc_addr;
      wire [23:0] desc_len;
      wire [3:0] ep;
      wire [15:0] dequeue_next;
      wire park;
      wire park_ioc;
      az_dma_desc_chan #(
          .CHANNEL(channel),
          .IN_EPS(IN_EPS),
          .AXI_ADDR_W(AXI_ADDR_W)
      ) u_chan (
          .clk(clk),
          .rst_n(rst_n),
          .reg_ep_in_cfg(reg_ep_in_cfg),
          .ring_size_all(ring_size_all),
          .ring_base_all(ring_base_all),
          .producer_all(producer_all),
          .dequeue_all(dequeue_all),
          .ring_wants(ring_wants),
          .ring_ready(ring_ready),
          .ring_hold(chan_hold),
          .stream_full(stream_full_hold),
          .abort_ring(abort_ring | error_stop_chan | {16'd0, in_rewind_all}),
          .ring_retiring(ring_retiring),
          .halted(halted_q),
          .iso_in(iso_in),
          .engine_take(engine_take[channel]),
          .engine_done_valid(engine_done_valid[channel]),
          .engine_done_code(engine_done_code[channel]),
          .engine_done_len(engine_done_len[channel]),
          .engine_boundary(engine_boundary[channel]),
          .engine_parkable(engine_parkable[channel]),
          .engine_waiting(engine_waiting[channel]),
          .desc_valid(chan_desc_valid[channel]),
          .desc_addr(desc_addr),
          .desc_len(desc_len),
          .desc_eot(chan_desc_eot[channel]),
          .abort(chan_abort[channel]),
          .release_ep(chan_release[channel]),
          .park(park),
          .park_ioc(park_ioc),
          .fetch_valid(chan_fetch_valid[channel]),
          .fetch_take(chan_fetch_take[channel]),
          .fetch_addr(fetch_addr),
          .fetch_beats(fetch_beats),
          .fetch_rd_valid(fetch_rd_valid),
          .fetch_rd_data(fetch_rd_data),
          .fetch_rd_last(fetch_rd_last),
          .fetch_rd_err(fetch_rd_err),
          .fetch_rd_tag(fetch_rd_tag),
          .fetch_error(chan_fetch_error[channel]),
          .fetch_error_oldest(chan_fetch_error_oldest[channel]),
          .done_valid(chan_done_valid[channel]),
          .done_take(chan_done_take[channel]),
          .done_addr(done_addr),
          .done_code(done_code),
          .done_len(done_len),
          .done_ioc(chan_done_ioc[channel]),
          .desc_error(chan_desc_error[channel]),
          .dequeue_next(dequeue_next),
          .active(chan_active[channel]),
          .ep(ep),
          .inflight(chan_inflight[channel])
      );
      assign chan_done_code[channel] = done_code;
      assign chan_done_len[channel] = done_len;
      assign chan_fetch_addr[channel] = fetch_addr;
      assign chan_fetch_beats[channel] = fetch_beats;
      assign chan_done_addr[channel] = done_addr;
      assign chan_desc_addr[channel] = desc_addr;
      assign chan_desc_len[channel] = desc_len;
      assign chan_ep[channel] = ep;
      assign chan_dequeue_next[channel] = dequeue_next;
      if (channel == 1) begin : g_park
        assign out_park = park;
        assign out_park_ioc = park_ioc;
      end else begin : g_park_in
        assign in_park = park;
        assign in_park_ioc = park_ioc;
      end
    end
  endgenerate

  // Drop the kept place of an OUT ring that halts. The descriptor completes as aborted with the
  // bytes written, except on the fetch error of the parked descriptor itself, which leaves
  // CONSUMER on it with no status write. The parked descriptor is the ring's oldest, so an
  // error on a later descriptor of its group read completes it like any other halt.
  wire [15:0] out_parked_all = {{(15 - OUT_EPS) {1'b0}}, out_parked};
  wire [15:0] out_halt_parked = halted_q[31:16] & out_parked_all;
  reg [15:0] out_fetch_failed_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fetch_failed_q <= 16'd0;
    end else begin
      out_fetch_failed_q <= (out_fetch_failed_q & out_parked_all) |
          (chan_fetch_error_oldest[1] ? (16'd1 << chan_ep[1]) : 16'd0);
    end
  end
  // The parked writer takes the halt also in the cycle of the hand-back itself
  wire [15:0] out_halt_abort = halted_q[31:16] & ~out_fetch_failed_q;

  // ---------------------------------------------------------------------
  // Engine ports
  // ---------------------------------------------------------------------

  assign in_desc_valid = chan_desc_valid[0];
  assign in_desc_ep = chan_ep[0];
  assign in_desc_addr = chan_desc_addr[0];
  assign in_desc_len = chan_desc_len[0];
  assign in_desc_skip = skip_take;
  assign in_desc_eot = chan_desc_eot[0];
  assign in_abort = chan_abort[0];
  assign in_release = chan_release[0];
  // Drop the packet kept for an IN ring on an error stop and on any halt, as on an abort
  assign in_abort_ring = abort_ring[IN_EPS:0] | error_stop_q[IN_EPS:0] | halted_q[IN_EPS:0];
  assign in_done_ready = chan_inflight[0] & chan_done_take[0];

  assign out_desc_valid = chan_desc_valid[1];
  assign out_desc_ep = chan_ep[1];
  assign out_desc_addr = chan_desc_addr[1];
  assign out_desc_len = chan_desc_len[1];
  assign out_desc_eot = chan_desc_eot[1];
  assign out_abort = chan_abort[1];
  assign out_release = chan_release[1];
  // Drop the parked place and the packet kept for an OUT ring on any halt, as on an abort
  assign out_abort_ring = abort_ring[16+OUT_EPS:16] | halted_q[16+OUT_EPS:16];
  assign out_done_ready = chan_inflight[1] & chan_done_take[1];

  assign fetch_req_valid = |chan_fetch_valid;
  assign fetch_req_addr = chan_fetch_addr[fetch_pick];
  assign fetch_req_beats = chan_fetch_beats[fetch_pick];
  assign fetch_req_tag = fetch_pick;

  // ---------------------------------------------------------------------
  // Status writes for descriptors that no engine holds
  // ---------------------------------------------------------------------

  wire parked_valid;
  wire parked_take;
  wire [15:0] park_abort_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] park_close_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] parked_code_q;
  wire [23:0] parked_len_q;
  wire [15:0] parked_next_q;
  wire parked_ioc_q;
  wire [AXI_ADDR_W-1:0] parked_addr_q;
  wire [1:0] retiring;

  az_dma_desc_parked #(
      .OUT_EPS(OUT_EPS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_parked (
      .clk(clk),
      .rst_n(rst_n),
      .ring_size_all(ring_size_all),
      .ring_base_all(ring_base_all),
      .producer_all(producer_all),
      .dequeue_all(dequeue_all),
      .reg_doorbell_value(reg_doorbell_value),
      .ep0_present({ring_present[16], ring_present[0]}),
      .out_abort_ring(abort_ring[31:16] | out_halt_abort),
      .ring_close(ring_close),
      .reg_doorbell_valid(reg_doorbell_valid),
      .doorbell_ring(doorbell_ring),
      .ctl_setup_valid(ctl_setup_valid),
      .chan_active(chan_active),
      .chan_ep({chan_ep[1], chan_ep[0]}),
      .out_desc_take(out_desc_take),
      .out_park(out_park),
      .out_park_ioc(out_park_ioc),
      .out_parked(out_parked),
      .out_park_query_ep(out_park_query_ep),
      .out_park_query_len(out_park_query_len),
      .in_abort_ring(abort_ring[15:0]),
      .in_halted(halted_q[15:0]),
      .in_desc_take(in_desc_take),
      .in_park(in_park),
      .in_park_ioc(in_park_ioc),
      .in_parked(in_parked),
      .in_handed_back(in_handed_back),
      .in_rewind(in_rewind_all),
      .in_forget(stream_forget),
      .in_park_busy(in_park_busy),
      .in_park_query_len(in_park_query_len),
      .in_parked_done(in_parked_done),
      .wb_busy(|chan_done_req),
      .wb_req_ready(wb_req_ready),
      .parked_valid(parked_valid),
      .parked_take(parked_take),
      .park_abort_q(park_abort_q),
      .park_close_q(park_close_q),
      .in_park_abort_q(in_park_abort_q),
      .parked_code_q(parked_code_q),
      .parked_ring_q(parked_ring_q),
      .parked_len_q(parked_len_q),
      .parked_next_q(parked_next_q),
      .parked_ioc_q(parked_ioc_q),
      .parked_addr_q(parked_addr_q),
      .retiring(retiring)
  );

  assign ring_retiring = {15'd0, retiring[1], 15'd0, retiring[0]};
  assign ring_closing  = {park_abort_q, 16'd0};

  // ---------------------------------------------------------------------
  // Status writes of isochronous IN descriptors
  // ---------------------------------------------------------------------

  az_dma_desc_iso #(
      .IN_EPS(IN_EPS),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_iso (
      .clk(clk),
      .rst_n(rst_n),
      .reg_ep_in_cfg(reg_ep_in_cfg),
      .ring_size_all(ring_size_all),
      .ring_base_all(ring_base_all),
      .dequeue_all(dequeue_all),
      .in_abort_ring(in_stop_retire),
      .iso_in(iso_in),
      .stream_in(stream_in),
      .stream_release(stream_release),
      .stream_head_len(stream_head_len),
      .stream_forget(stream_forget),
      .chan_silent(in_silent),
      .late_stream_q(late_stream_q),
      .late_busy(late_state_busy),
      .chan_active(chan_active[0]),
      .chan_ep(chan_ep[0]),
      .chan_done_valid(chan_done_valid[0]),
      .chan_done_code(chan_done_code[0]),
      .chan_done_ioc(chan_done_ioc[0]),
      .iso_hold(iso_hold),
      .iso_wait(iso_wait),
      .fail_wait_q(fail_wait_q),
      .retire_iso_q(retire_iso_q),
      .wb_busy((|chan_done_req) | parked_valid),
      .wb_req_ready(wb_req_ready),
      .late_valid(late_valid),
      .late_take(late_take),
      .late_ep_q(late_ep_q),
      .late_code_q(late_code_q),
      .late_len_q(late_len_q),
      .late_ioc_q(late_ioc_q),
      .late_addr_q(late_addr_q),
      .epb_iso_done_valid(epb_iso_done_valid),
      .dma_iso_done_ready(dma_iso_done_ready),
      .epb_iso_done_ep(epb_iso_done_ep),
      .epb_iso_done_len(epb_iso_done_len),
      .epb_iso_done_missed(epb_iso_done_missed),
      .dma_iso_flush(dma_iso_flush)
  );

  // ---------------------------------------------------------------------
  // Status write-back
  // ---------------------------------------------------------------------

  wire chan_done_any = |chan_done_req;
  wire late_pick = ~chan_done_any & ~parked_valid;
  wire [3:0] wb_code = chan_done_any ? chan_done_code[wb_pick] :
      (late_pick ? late_code_q : parked_code_q);
  wire [4:0] wb_ring = chan_done_any ? {wb_pick, chan_ep[wb_pick]} :
      (late_pick ? {1'b0, late_ep_q} : parked_ring_q);
  wire wb_take = (chan_done_req[0] & wb_req_ready) | chan_done_take[1] | parked_take | late_take;
  wire [23:0] wb_len = chan_done_any ? chan_done_len[wb_pick] :
      (late_pick ? late_len_q : parked_len_q);
  wire wb_ioc = chan_done_any ? chan_done_ioc[wb_pick] : (late_pick ? late_ioc_q : parked_ioc_q);

  assign wb_req_valid = chan_done_any | parked_valid | late_valid;
  assign wb_req_addr  = chan_done_any ? chan_done_addr[wb_pick][AXI_ADDR_W-1:0] :
      (late_pick ? late_addr_q : parked_addr_q);
  assign wb_req_data = {1'b1, 3'd0, wb_code, wb_len, 32'd0};
  assign wb_req_strb = 8'hF0;
  assign wb_req_tag = {wb_ioc, wb_ring};

  // Register the response to keep the tag decode off the index update
  reg resp_valid_q;
  reg resp_err_q;
  reg [WB_TAG_W-1:0] resp_tag_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      resp_err_q   <= 1'b0;
      resp_tag_q   <= {WB_TAG_W{1'b0}};
    end else begin
      resp_valid_q <= wb_resp_valid;
      resp_err_q   <= wb_resp_err;
      resp_tag_q   <= wb_resp_tag;
    end
  end

  wire [4:0] resp_ring = resp_tag_q[4:0];
  wire resp_ioc = resp_tag_q[5];

  // Register the error stop, off the AXI response and read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_stop_q <= {RINGS{1'b0}};
    end else begin
      error_stop_q <= ((resp_valid_q && resp_err_q) ? (32'd1 << resp_ring) : 32'd0) |
          (chan_fetch_error[0] ? (32'd1 << {1'b0, chan_ep[0]}) : 32'd0) |
          (chan_fetch_error[1] ? (32'd1 << {1'b1, chan_ep[1]}) : 32'd0);
    end
  end

  // ---------------------------------------------------------------------
  // Ring indices, halts and events
  // ---------------------------------------------------------------------

  // A rewound ring is not idle until its held completions are forgotten, so its
  // write-back carries the rewound CONSUMER
  wire [31:0] index_idle;
  assign ring_idle = index_idle & ~{16'd0, rewind_waiting};

  az_dma_desc_index #(
      .IN_EPS (IN_EPS),
      .OUT_EPS(OUT_EPS)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .ring_present(ring_present),
      .ring_enabled(ring_enabled),
      .abort_request(abort_request),
      .clear_halt_ring(clear_halt_ring),
      .ctl_setup_valid(ctl_setup_valid),
      .ring_retiring(ring_retiring),
      // Hold the halt back from the cycle it starts, a cycle before the parked flags show it
      .park_abort({
        park_abort_q | out_halt_parked, in_park_abort_q | (in_handed_back & halted_q[15:0])
      }),
      .reg_doorbell_valid(reg_doorbell_valid),
      .doorbell_ring(doorbell_ring),
      .doorbell_index(reg_doorbell_value[15:0]),
      .wb_take(wb_take),
      .late_take(late_take),
      .wb_ring(wb_ring),
      .wb_code(wb_code),
      .wb_next(chan_done_any ? chan_dequeue_next[wb_pick] : parked_next_q),
      .iso_hold(iso_hold),
      .iso_next(chan_dequeue_next[0]),
      .chan_active(chan_active),
      .chan_ep_all({chan_ep[1], chan_ep[0]}),
      .chan_fetch_error(chan_fetch_error),
      .chan_desc_error(chan_desc_error),
      .resp_valid(resp_valid_q),
      .resp_err(resp_err_q),
      .resp_ring(resp_ring),
      .resp_ioc(resp_ioc),
      .ring_load_valid(ring_load_valid),
      .ring_load_id(ring_load_id),
      .ring_load_producer(ring_load_producer),
      .ring_load_consumer(ring_load_consumer),
      .ring_clear_valid(ring_clear_valid),
      .ring_clear_id(ring_clear_id),
      .in_forget(stream_forget),
      .in_forget_held(held_count_all),
      .ring_error(ring_error),
      .ring_idle(index_idle),
      .ring_empty(ring_empty),
      .producer_all(producer_all),
      .dequeue_all(dequeue_all),
      .ring_pending(ring_pending),
      .halted_q(halted_q),
      .enabled_q(enabled_q),
      .dma_ep_in_consumer(dma_ep_in_consumer),
      .dma_ep_out_consumer(dma_ep_out_consumer),
      .dma_ep_in_halt(dma_ep_in_halt),
      .dma_ep_out_halt(dma_ep_out_halt),
      .dma_ep_in_done(dma_ep_in_done),
      .dma_ep_out_done(dma_ep_out_done),
      .dma_err_axi(dma_err_axi),
      .dma_err_axi_detail(dma_err_axi_detail),
      .dma_err_desc(dma_err_desc),
      .dma_err_desc_detail(dma_err_desc_detail)
  );

endmodule
