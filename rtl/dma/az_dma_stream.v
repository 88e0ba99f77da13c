// Stream contexts

module az_dma_stream #(
    parameter integer IN_EPS     = 15,
    parameter integer OUT_EPS    = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    // Endpoint configuration. EP0 slices and the fields of other units are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 32*(IN_EPS+1)-1:0] reg_ep_in_ring_size,
    input wire [32*(OUT_EPS+1)-1:0] reg_ep_out_ring_size,
    input wire [ 64*(IN_EPS+1)-1:0] reg_ep_in_ring_base,
    input wire [64*(OUT_EPS+1)-1:0] reg_ep_out_ring_base,

    // Doorbells and commands, and what the ring engine sees of them
    input wire reg_doorbell_valid,
    input wire reg_doorbell_in,
    input wire [3:0] reg_doorbell_ep,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] reg_doorbell_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire reg_ep_cmd_in,
    input wire [3:0] reg_ep_cmd_ep,
    input wire [4:0] reg_ep_cmd_bits,
    input wire [7:0] reg_ep_cmd_stream,
    input wire reg_ep_cmd_valid,
    input wire usb_reset,
    output wire dst_doorbell_valid,
    output wire [4:0] dst_cmd_bits,

    // Protocol layer
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [IN_EPS:0] str_in_load,
    input wire [5*(IN_EPS+1)-1:0] str_in_stream,
    input wire [OUT_EPS:0] str_out_load,
    input wire [5*(OUT_EPS+1)-1:0] str_out_stream,
    input wire [IN_EPS:0] str_in_rewind,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [IN_EPS:0] dst_in_unload,
    output reg [OUT_EPS:0] dst_out_unload,
    output reg [IN_EPS:0] dst_in_empty,
    output reg [OUT_EPS:0] dst_out_empty,
    output reg [IN_EPS:0] dst_ep_in_end,
    output reg [OUT_EPS:0] dst_ep_out_end,
    output reg [OUT_EPS:0] dst_out_transfer_end,

    // Ring geometry seen by the ring engine
    output wire [ 32*(IN_EPS+1)-1:0] dst_in_ring_size,
    output wire [32*(OUT_EPS+1)-1:0] dst_out_ring_size,
    output wire [ 64*(IN_EPS+1)-1:0] dst_in_ring_base,
    output wire [64*(OUT_EPS+1)-1:0] dst_out_ring_base,

    // Ring engine
    output wire [31:0] ring_hold,
    output reg ring_load_valid,
    output reg [4:0] ring_load_id,
    output reg [15:0] ring_load_producer,
    output reg [15:0] ring_load_consumer,
    output reg [23:0] ring_load_offset,
    output wire [15:0] ring_rewind,
    output reg ring_clear_valid,
    output reg [4:0] ring_clear_id,
    output reg [31:0] ring_error,
    output reg [31:0] ring_forget,
    output reg [31:0] ring_close,
    input wire [31:0] ring_closing,
    input wire [31:0] ring_idle,
    input wire [31:0] ring_empty,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [16*(IN_EPS+1)-1:0] dma_ep_in_consumer,
    input wire [16*(OUT_EPS+1)-1:0] dma_ep_out_consumer,
    input wire [24*(IN_EPS+1)-1:0] dma_in_restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire out_desc_take,
    input wire [3:0] out_desc_ep,
    input wire out_desc_eot,
    input wire out_park,
    input wire out_boundary,
    input wire out_done_pop,
    input wire [3:0] out_done_code,

    // Packets of aborted OUT streams, released from the OUT buffer unread
    input wire [OUT_EPS:0] epb_out_avail,
    output wire discard_valid,
    output wire [3:0] discard_ep,
    input wire discard_ready,

    // Context reads, one burst of two beats
    output reg ctx_rd_req_valid,
    input wire ctx_rd_req_ready,
    output reg [AXI_ADDR_W-1:0] ctx_rd_req_addr,
    input wire ctx_rd_valid,
    // The high ring address bits of the context and its reserved bytes are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] ctx_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire ctx_rd_last,
    input wire ctx_rd_err,

    // Context write-backs, one beat with byte strobes
    output reg ctx_wr_req_valid,
    input wire ctx_wr_req_ready,
    output reg [AXI_ADDR_W-1:0] ctx_wr_req_addr,
    output reg [63:0] ctx_wr_req_data,
    input wire ctx_wr_resp_valid,
    input wire ctx_wr_resp_err,

    // AXI error, with its detail word
    output reg [ 1:0] dst_err_axi,
    output reg [31:0] dst_err_axi_detail
);

  // Shared constant tables, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "az_packet.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RINGS = 32;

  // Ring steps
  localparam [2:0] RING_EMPTY = 3'd0;
  localparam [2:0] RING_FETCH = 3'd1;
  localparam [2:0] RING_READ = 3'd2;
  localparam [2:0] RING_READY = 3'd3;
  localparam [2:0] RING_DRAIN = 3'd4;
  localparam [2:0] RING_WRITE = 3'd5;
  localparam [2:0] RING_WRITE_WAIT = 3'd6;
  localparam [2:0] RING_CLOSE = 3'd7;

  // Context access steps, shared by the read and the write port
  localparam [2:0] ACCESS_IDLE = 3'd0;
  localparam [2:0] ACCESS_SELECT = 3'd1;
  localparam [2:0] ACCESS_SUM = 3'd2;
  localparam [2:0] ACCESS_ADDR = 3'd3;
  localparam [2:0] ACCESS_BUSY = 3'd4;

  localparam [1:0] DETAIL_CONTEXT = 2'd3;
  localparam [3:0] CODE_SUCCESS = 4'd1;

  genvar ring;
  integer scan;

  // ---------------------------------------------------------------------
  // Per-ring view, ring r = {OUT, endpoint}
  // ---------------------------------------------------------------------

  wire [RINGS-1:0] stream_ring;
  wire [RINGS-1:0] want_load;
  wire [4:0] want_stream[0:RINGS-1];
  wire [63:0] array_base[0:RINGS-1];
  wire [15:0] ring_consumer[0:RINGS-1];
  wire [23:0] ring_restart[0:RINGS-1];
  wire [RINGS-1:0] want_rewind;

  reg [2:0] step_q[0:RINGS-1];
  reg [4:0] stream_q[0:RINGS-1];
  // A stream's ring lies in the 4 GB of its context array, so only the low
  // address bits of each ring are kept
  reg [27:0] base_q[0:RINGS-1];
  reg [3:0] log2_q[0:RINGS-1];
  reg [RINGS-1:0] discard_q;
  reg db_seen_q;
  reg [15:0] db_value_q;

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      localparam integer EP = ring % 16;
      localparam integer IS_OUT = ring / 16;
      localparam integer PRESENT = (EP != 0 && (IS_OUT == 0 ? EP <= IN_EPS : EP <= OUT_EPS)) ? 1 : 0;
      if (PRESENT != 0) begin : g_present
        wire [31:0] cfg;
        if (IS_OUT != 0) begin : g_out
          assign cfg = reg_ep_out_cfg[32*EP+:32];
          assign want_load[ring] = str_out_load[EP];
          assign want_stream[ring] = str_out_stream[5*EP+:5];
          assign array_base[ring] = reg_ep_out_ring_base[64*EP+:64];
          assign ring_consumer[ring] = dma_ep_out_consumer[16*EP+:16];
          assign ring_restart[ring] = 24'd0;
          assign want_rewind[ring] = 1'b0;
        end else begin : g_in
          assign cfg = reg_ep_in_cfg[32*EP+:32];
          assign want_load[ring] = str_in_load[EP];
          assign want_stream[ring] = str_in_stream[5*EP+:5];
          assign array_base[ring] = reg_ep_in_ring_base[64*EP+:64];
          assign ring_consumer[ring] = dma_ep_in_consumer[16*EP+:16];
          assign ring_restart[ring] = dma_in_restart[24*EP+:24];
          assign want_rewind[ring] = str_in_rewind[EP];
        end
        assign stream_ring[ring] = cfg[CFG_STREAMS_BIT] && cfg[CFG_TYPE_LSB+:2] == EPTYPE_BULK;
      end else begin : g_absent
        assign stream_ring[ring] = 1'b0;
        assign want_load[ring] = 1'b0;
        assign want_stream[ring] = 5'd0;
        assign array_base[ring] = 64'd0;
        assign ring_consumer[ring] = 16'd0;
        assign ring_restart[ring] = 24'd0;
        assign want_rewind[ring] = 1'b0;
      end
    end
  endgenerate

  // Hold a stream ring in the engine unless its stream is ready
  reg [RINGS-1:0] ready_ring;
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      ready_ring[scan] = step_q[scan] == RING_READY && want_load[scan];
    end
  end
  // A refused IN stream is held from its rewind request until its unload
  reg [RINGS-1:0] rewind_ring;
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      rewind_ring[scan] = stream_ring[scan] && want_rewind[scan] && step_q[scan] != RING_EMPTY;
    end
  end
  assign ring_rewind = rewind_ring[15:0];
  assign ring_hold = stream_ring & ~(ready_ring & ~discard_q & ~rewind_ring);

  // Give a stream ring the geometry of its loaded context
  generate
    for (ring = 0; ring <= IN_EPS; ring = ring + 1) begin : g_in_geometry
      assign dst_in_ring_base[64*ring+:64] = stream_ring[ring] ?
          {reg_ep_in_ring_base[64*ring+32+:32], base_q[ring], 4'd0} :
          reg_ep_in_ring_base[64*ring+:64];
      assign dst_in_ring_size[32*ring+:32] = stream_ring[ring] ?
          {reg_ep_in_ring_size[32*ring+5+:27], 1'b0, log2_q[ring]} :
          reg_ep_in_ring_size[32*ring+:32];
    end
    for (ring = 0; ring <= OUT_EPS; ring = ring + 1) begin : g_out_geometry
      assign dst_out_ring_base[64*ring+:64] = stream_ring[16+ring] ?
          {reg_ep_out_ring_base[64*ring+32+:32], base_q[16+ring], 4'd0} :
          reg_ep_out_ring_base[64*ring+:64];
      assign dst_out_ring_size[32*ring+:32] = stream_ring[16+ring] ?
          {reg_ep_out_ring_size[32*ring+5+:27], 1'b0, log2_q[16+ring]} :
          reg_ep_out_ring_size[32*ring+:32];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Doorbells and aborts of stream rings
  // ---------------------------------------------------------------------

  wire [4:0] db_ring = {~reg_doorbell_in, reg_doorbell_ep};
  wire [7:0] db_stream = reg_doorbell_value[31:24];
  wire [2:0] db_step = step_q[db_ring];
  wire db_current = db_stream == {3'd0, stream_q[db_ring]} + 8'd1;
  // Only the ring whose context is being read can miss a doorbell. A ring still
  // waiting for the read port reads the producer index that software wrote first.
  wire db_loading = db_current && db_step == RING_READ;
  assign dst_doorbell_valid = reg_doorbell_valid &&
      (!stream_ring[db_ring] || (db_current && db_step == RING_READY));

  // An abort of another stream, or of an endpoint with no stream loaded, leaves the ring alone
  wire [4:0] cmd_ring = {~reg_ep_cmd_in, reg_ep_cmd_ep};
  wire cmd_applies = !stream_ring[cmd_ring] || (step_q[cmd_ring] != RING_EMPTY &&
      (reg_ep_cmd_stream == 8'd0 || reg_ep_cmd_stream == {3'd0, stream_q[cmd_ring]} + 8'd1));
  assign dst_cmd_bits = {reg_ep_cmd_bits[4:1], reg_ep_cmd_bits[EPCMD_ABORT] && cmd_applies};

  // Drop the buffered packets of an aborted OUT stream, so that none of them
  // reaches its ring once the halt is cleared
  reg [RINGS-1:0] discard_set;
  always @(*) begin
    discard_set = {RINGS{1'b0}};
    for (scan = 16; scan < RINGS; scan = scan + 1) begin
      if (stream_ring[scan] && step_q[scan] != RING_EMPTY && (usb_reset ||
          (reg_ep_cmd_valid && reg_ep_cmd_bits[EPCMD_ABORT] && cmd_applies &&
           cmd_ring == scan[4:0]))) begin
        discard_set[scan] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // End of an OUT transfer at its descriptor with EOT
  // ---------------------------------------------------------------------

  // The OUT channel finishes its ring's completions before it takes another
  // ring, so every completion belongs to the ring of the last take. Count the
  // completions still to come, and flag each of them that has EOT, oldest in
  // bit 0. The channel holds at most four.
  reg [3:0] out_ring_ep_q;
  reg [3:0] out_open_q;
  reg [3:0] eot_open_q;
  wire [3:0] open_base = (out_boundary ? 4'd0 : out_open_q) - {3'd0, out_done_pop};
  wire [3:0] open_next = open_base + {3'd0, out_desc_take} - {3'd0, out_park};
  wire eot_done = out_done_pop && eot_open_q[0];
  wire [4:0] out_ring = {1'b1, out_ring_ep_q};

  // Drop the popped flag, clear the parked one and set the taken one
  wire [3:0] eot_kept = out_boundary ? 4'd0 :
      (out_done_pop ? {1'b0, eot_open_q[3:1]} : eot_open_q);
  wire eot_take = out_desc_take && out_desc_eot && stream_ring[{1'b1, out_desc_ep}];
  wire [1:0] newest_place = out_open_q[1:0] - 2'd1;
  wire [3:0] eot_parked = out_park ? (4'd1 << newest_place) : 4'd0;
  wire [3:0] eot_taken = eot_take ? (4'd1 << open_base[1:0]) : 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ring_ep_q <= 4'd0;
      out_open_q <= 4'd0;
      eot_open_q <= 4'd0;
    end else begin
      out_open_q <= open_next;
      if (out_desc_take) out_ring_ep_q <= out_desc_ep;

      // A parked descriptor completes only after it is taken again
      eot_open_q <= (eot_kept & ~eot_parked) | eot_taken;
    end
  end

  // ---------------------------------------------------------------------
  // Context port arbitration
  // ---------------------------------------------------------------------

  reg [RINGS-1:0] fetch_wanted;
  reg [RINGS-1:0] write_wanted;
  always @(*) begin
    for (scan = 0; scan < RINGS; scan = scan + 1) begin
      fetch_wanted[scan] = step_q[scan] == RING_FETCH;
      write_wanted[scan] = step_q[scan] == RING_WRITE;
    end
  end

  reg [2:0] rd_step_q;
  reg [4:0] rd_ring_q;
  reg [4:0] rd_last_q;
  reg [59:0] rd_base_q;
  reg [16:0] rd_low_q;
  reg [43:0] rd_high_next_q;
  reg [4:0] rd_stream_q;
  reg rd_beat_q;
  reg rd_err_q;
  reg [2:0] wr_step_q;
  reg [4:0] wr_ring_q;
  reg [4:0] wr_last_q;
  reg [59:0] wr_base_q;
  reg [16:0] wr_low_q;
  reg [43:0] wr_high_next_q;
  reg [4:0] wr_stream_q;

  wire [5:0] rd_pick;
  az_round_robin u_rd_pick (
      .requests(fetch_wanted),
      .last(rd_last_q),
      .pick(rd_pick)
  );
  wire [5:0] wr_pick;
  az_round_robin u_wr_pick (
      .requests(write_wanted),
      .last(wr_last_q),
      .pick(wr_pick)
  );

  // Add 16 bytes per stream ID to the array base in a low and a high part, to
  // keep the carry chain short
  wire [59:0] rd_entry = {rd_low_q[16] ? rd_high_next_q : rd_base_q[59:16], rd_low_q[15:0]};
  wire [59:0] wr_entry = {wr_low_q[16] ? wr_high_next_q : wr_base_q[59:16], wr_low_q[15:0]};

  wire rd_beat = ctx_rd_valid && rd_step_q == ACCESS_BUSY;
  wire rd_done = rd_beat && ctx_rd_last;
  wire rd_failed = rd_err_q || ctx_rd_err;
  wire wr_done = ctx_wr_resp_valid && wr_step_q == ACCESS_BUSY;

  // Builds with fewer endpoints use the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rd_onehot = 16'd1 << rd_ring_q[3:0];
  wire [15:0] wr_onehot = 16'd1 << wr_ring_q[3:0];
  wire [15:0] failed_in = (rd_done && rd_failed && !rd_ring_q[4]) ? rd_onehot : 16'd0;
  wire [15:0] failed_out = (rd_done && rd_failed && rd_ring_q[4]) ? rd_onehot : 16'd0;
  wire [15:0] ended_in = (wr_done && !wr_ring_q[4]) ? wr_onehot : 16'd0;
  wire [15:0] ended_out = (wr_done && wr_ring_q[4]) ? wr_onehot : 16'd0;
  wire [15:0] transfer_end_out = (eot_done && out_done_code == CODE_SUCCESS &&
      step_q[out_ring] == RING_READY) ? (16'd1 << out_ring_ep_q) : 16'd0;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the producer index from a doorbell seen during the load, which is newer than memory
  wire [15:0] context_producer = ctx_rd_data[15:0];
  wire db_now = reg_doorbell_valid && stream_ring[db_ring] && db_loading;
  wire [15:0] load_producer = db_now ? reg_doorbell_value[15:0] :
      (db_seen_q ? db_value_q : context_producer);

  // Read port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_step_q <= ACCESS_IDLE;
      rd_ring_q <= 5'd0;
      rd_last_q <= 5'd31;
      rd_base_q <= 60'd0;
      rd_low_q <= 17'd0;
      rd_high_next_q <= 44'd0;
      rd_stream_q <= 5'd0;
      rd_beat_q <= 1'b0;
      rd_err_q <= 1'b0;
      ctx_rd_req_valid <= 1'b0;
      ctx_rd_req_addr <= {AXI_ADDR_W{1'b0}};
    end else begin
      case (rd_step_q)
        ACCESS_IDLE: begin
          if (rd_pick[5]) begin
            rd_ring_q <= rd_pick[4:0];
            rd_last_q <= rd_pick[4:0];
            rd_step_q <= ACCESS_SELECT;
          end
        end
        ACCESS_SELECT: begin
          rd_base_q   <= array_base[rd_ring_q][63:4];
          rd_stream_q <= stream_q[rd_ring_q];
          rd_step_q   <= ACCESS_SUM;
        end
        ACCESS_SUM: begin
          rd_low_q <= {1'b0, rd_base_q[15:0]} + {11'd0, rd_stream_q} + 17'd1;
          rd_high_next_q <= rd_base_q[59:16] + 44'd1;
          rd_step_q <= ACCESS_ADDR;
        end
        ACCESS_ADDR: begin
          ctx_rd_req_valid <= 1'b1;
          ctx_rd_req_addr <= {rd_entry, 4'd0};
          rd_beat_q <= 1'b0;
          rd_err_q <= 1'b0;
          rd_step_q <= ACCESS_BUSY;
        end
        default: begin
          if (ctx_rd_req_valid && ctx_rd_req_ready) ctx_rd_req_valid <= 1'b0;
          if (rd_beat) begin
            rd_beat_q <= 1'b1;
            if (ctx_rd_err) rd_err_q <= 1'b1;
            if (ctx_rd_last) rd_step_q <= ACCESS_IDLE;
          end
        end
      endcase
    end
  end

  // Write port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_step_q <= ACCESS_IDLE;
      wr_ring_q <= 5'd0;
      wr_last_q <= 5'd31;
      wr_base_q <= 60'd0;
      wr_low_q <= 17'd0;
      wr_high_next_q <= 44'd0;
      wr_stream_q <= 5'd0;
      ctx_wr_req_valid <= 1'b0;
      ctx_wr_req_addr <= {AXI_ADDR_W{1'b0}};
      ctx_wr_req_data <= 64'd0;
    end else begin
      case (wr_step_q)
        ACCESS_IDLE: begin
          if (wr_pick[5]) begin
            wr_ring_q <= wr_pick[4:0];
            wr_last_q <= wr_pick[4:0];
            wr_step_q <= ACCESS_SELECT;
          end
        end
        ACCESS_SELECT: begin
          wr_base_q <= array_base[wr_ring_q][63:4];
          wr_stream_q <= stream_q[wr_ring_q];
          // Write the restart point of a rewound IN stream, and 0 for every other unload
          ctx_wr_req_data <= rewind_ring[wr_ring_q] ?
              {ring_restart[wr_ring_q][15:0], ring_consumer[wr_ring_q], 8'd0,
               ring_restart[wr_ring_q][23:16], 16'd0} :
              {16'd0, ring_consumer[wr_ring_q], 32'd0};
          wr_step_q <= ACCESS_SUM;
        end
        ACCESS_SUM: begin
          wr_low_q <= {1'b0, wr_base_q[15:0]} + {11'd0, wr_stream_q} + 17'd1;
          wr_high_next_q <= wr_base_q[59:16] + 44'd1;
          wr_step_q <= ACCESS_ADDR;
        end
        ACCESS_ADDR: begin
          ctx_wr_req_valid <= 1'b1;
          ctx_wr_req_addr <= {wr_entry, 4'b1000};
          wr_step_q <= ACCESS_BUSY;
        end
        default: begin
          if (ctx_wr_req_valid && ctx_wr_req_ready) ctx_wr_req_valid <= 1'b0;
          if (wr_done) wr_step_q <= ACCESS_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // Release of discarded packets
  // ---------------------------------------------------------------------

  // Wait for the buffer to update its flags after each release
  reg discard_valid_q;
  reg [3:0] discard_ep_q;
  reg [1:0] discard_holdoff_q;
  reg [4:0] discard_pick;
  wire [15:0] avail_all = {{(15 - OUT_EPS) {1'b0}}, epb_out_avail};
  always @(*) begin
    discard_pick = 5'd0;
    for (scan = RINGS - 1; scan >= 16; scan = scan - 1) begin
      if (discard_q[scan] && ring_idle[scan] && avail_all[scan-16]) begin
        discard_pick = {1'b1, scan[3:0]};
      end
    end
  end
  assign discard_valid = discard_valid_q && discard_q[{1'b1, discard_ep_q}] &&
      avail_all[discard_ep_q];
  assign discard_ep = discard_ep_q;
  wire discard_fire = discard_valid && discard_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_valid_q <= 1'b0;
      discard_ep_q <= 4'd0;
      discard_holdoff_q <= 2'd0;
    end else begin
      if (discard_fire || (discard_valid_q && !discard_valid)) begin
        discard_valid_q   <= 1'b0;
        discard_holdoff_q <= 2'd3;
      end else if (discard_holdoff_q != 2'd0) begin
        discard_holdoff_q <= discard_holdoff_q - 2'd1;
      end else if (!discard_valid_q && discard_pick[4]) begin
        discard_valid_q <= 1'b1;
        discard_ep_q <= discard_pick[3:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Ring steps
  // ---------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        step_q[scan]   <= RING_EMPTY;
        stream_q[scan] <= 5'd0;
        base_q[scan]   <= 28'd0;
        log2_q[scan]   <= 4'd0;
      end
      discard_q <= {RINGS{1'b0}};
      db_seen_q <= 1'b0;
      db_value_q <= 16'd0;
      ring_load_valid <= 1'b0;
      ring_load_id <= 5'd0;
      ring_load_producer <= 16'd0;
      ring_load_consumer <= 16'd0;
      ring_load_offset <= 24'd0;
      ring_clear_valid <= 1'b0;
      ring_clear_id <= 5'd0;
      ring_error <= {RINGS{1'b0}};
      ring_forget <= {RINGS{1'b0}};
      ring_close <= {RINGS{1'b0}};
      dst_in_unload <= {(IN_EPS + 1) {1'b0}};
      dst_out_unload <= {(OUT_EPS + 1) {1'b0}};
      dst_in_empty <= {(IN_EPS + 1) {1'b0}};
      dst_out_empty <= {(OUT_EPS + 1) {1'b0}};
      dst_ep_in_end <= {(IN_EPS + 1) {1'b0}};
      dst_ep_out_end <= {(OUT_EPS + 1) {1'b0}};
      dst_out_transfer_end <= {(OUT_EPS + 1) {1'b0}};
      dst_err_axi <= 2'd0;
      dst_err_axi_detail <= 32'd0;
    end else begin
      ring_load_valid <= 1'b0;
      ring_clear_valid <= 1'b0;
      ring_error <= {RINGS{1'b0}};
      ring_forget <= {RINGS{1'b0}};
      ring_close <= {RINGS{1'b0}};
      dst_in_unload <= failed_in[IN_EPS:0] | ended_in[IN_EPS:0];
      dst_out_unload <= failed_out[OUT_EPS:0] | ended_out[OUT_EPS:0];
      dst_in_empty <= ring_empty[wr_ring_q] ? ended_in[IN_EPS:0] : {(IN_EPS + 1) {1'b0}};
      dst_out_empty <= ring_empty[wr_ring_q] ? ended_out[OUT_EPS:0] : {(OUT_EPS + 1) {1'b0}};
      dst_ep_in_end <= ended_in[IN_EPS:0];
      dst_ep_out_end <= ended_out[OUT_EPS:0];
      dst_out_transfer_end <= transfer_end_out[OUT_EPS:0];
      discard_q <= discard_q | discard_set;
      dst_err_axi <= {1'b0, rd_done && rd_failed} + {1'b0, wr_done && ctx_wr_resp_err};

      for (scan = 0; scan < RINGS; scan = scan + 1) begin
        case (step_q[scan])
          RING_EMPTY: begin
            if (want_load[scan] && stream_ring[scan]) begin
              step_q[scan]   <= RING_FETCH;
              stream_q[scan] <= want_stream[scan];
            end
          end
          RING_FETCH: begin
            if (rd_step_q == ACCESS_IDLE && rd_pick[5] && rd_pick[4:0] == scan[4:0]) begin
              step_q[scan] <= RING_READ;
            end
          end
          RING_READY: begin
            if (!want_load[scan]) step_q[scan] <= RING_DRAIN;
          end
          // Complete a partly written OUT descriptor before CONSUMER is written back, so
          // that the next load of the stream goes on after it instead of writing it again
          RING_DRAIN: begin
            if (ring_idle[scan]) begin
              if (scan >= 16) begin
                step_q[scan] <= RING_CLOSE;
                ring_close[scan] <= 1'b1;
              end else begin
                step_q[scan] <= RING_WRITE;
              end
            end
          end
          RING_CLOSE: begin
            if (!ring_close[scan] && !ring_closing[scan] && ring_idle[scan]) begin
              step_q[scan] <= RING_WRITE;
            end
          end
          RING_WRITE: begin
            if (wr_step_q == ACCESS_IDLE && wr_pick[5] && wr_pick[4:0] == scan[4:0]) begin
              step_q[scan] <= RING_WRITE_WAIT;
            end
          end
          default: begin
          end
        endcase
      end

      // Keep a doorbell that arrives while the context is read
      if (db_now) begin
        db_seen_q  <= 1'b1;
        db_value_q <= reg_doorbell_value[15:0];
      end

      // Take the context, or report the failed load
      if (rd_beat && !rd_beat_q) begin
        base_q[rd_ring_q] <= ctx_rd_data[31:4];
        log2_q[rd_ring_q] <= ctx_rd_data[3:0];
      end
      if (rd_done) begin
        db_seen_q <= 1'b0;
        if (rd_failed) begin
          step_q[rd_ring_q] <= RING_EMPTY;
          discard_q[rd_ring_q] <= 1'b0;
          ring_error[rd_ring_q] <= 1'b1;
          dst_err_axi_detail <= {22'd0, DETAIL_CONTEXT, ~rd_ring_q[4], 3'd0, rd_ring_q[3:0]};
        end else begin
          step_q[rd_ring_q] <= want_load[rd_ring_q] ? RING_READY : RING_DRAIN;
          ring_load_valid <= 1'b1;
          ring_load_id <= rd_ring_q;
          ring_load_producer <= load_producer;
          ring_load_consumer <= ctx_rd_data[47:32];
          ring_load_offset <= rd_ring_q[4] ? 24'd0 : {ctx_rd_data[23:16], ctx_rd_data[63:48]};
        end
      end

      // Finish the unload once the consumer index is in memory
      if (wr_done) begin
        // The engines keep the place of a parked descriptor per endpoint, and
        // the next stream must not resume it
        step_q[wr_ring_q] <= RING_EMPTY;
        discard_q[wr_ring_q] <= 1'b0;
        ring_forget[wr_ring_q] <= 1'b1;
        ring_clear_valid <= 1'b1;
        ring_clear_id <= wr_ring_q;
        if (ctx_wr_resp_err) begin
          ring_error[wr_ring_q] <= 1'b1;
          if (!(rd_done && rd_failed)) begin
            dst_err_axi_detail <= {22'd0, DETAIL_CONTEXT, ~wr_ring_q[4], 3'd0, wr_ring_q[3:0]};
          end
        end
      end
    end
  end

endmodule
