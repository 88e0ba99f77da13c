// Held IN status writes

module az_dma_desc_iso #(
    parameter integer IN_EPS     = 15,
    parameter integer AXI_ADDR_W = 64
) (
    input wire clk,
    input wire rst_n,

    // Ring state. Only the IN endpoint types and the IN ring geometry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [32*(IN_EPS+1)-1:0] reg_ep_in_cfg,
    input wire [32*32-1:0] ring_size_all,
    input wire [64*32-1:0] ring_base_all,
    input wire [16*32-1:0] dequeue_all,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [IN_EPS:0] in_abort_ring,
    output wire [15:0] iso_in,

    // Stream IN rings: their held completions are written once the host has
    // acknowledged them
    input wire [15:0] stream_in,
    input wire [15:0] stream_release,
    input wire [24*16-1:0] stream_head_len,
    input wire [15:0] stream_forget,
    input wire chan_silent,
    output reg late_stream_q,
    output wire late_busy,

    // IN channel and its completion
    input wire chan_active,
    input wire [3:0] chan_ep,
    input wire chan_done_valid,
    input wire [3:0] chan_done_code,
    input wire chan_done_ioc,
    output wire iso_hold,
    output wire iso_wait,
    output reg [15:0] fail_wait_q,
    output reg [15:0] retire_iso_q,

    // Status write of the oldest held descriptor, after the other write-backs
    input wire wb_busy,
    input wire wb_req_ready,
    output wire late_valid,
    output wire late_take,
    output reg [3:0] late_ep_q,
    output reg [3:0] late_code_q,
    output reg [23:0] late_len_q,
    output reg late_ioc_q,
    output reg [AXI_ADDR_W-1:0] late_addr_q,

    // Packets that left the buffer, and the flush of a ring's packets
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

  localparam [3:0] CODE_SUCCESS = 4'd1;
  localparam [3:0] CODE_ABORTED = 4'd3;
  localparam [3:0] CODE_MISSED = 4'd7;

  integer scan;

  // Hold a successful completion of an isochronous IN ring until its packet
  // leaves the buffer, and of a stream IN ring until the host has acknowledged
  // its last byte, and let any other completion wait behind the held ones. The
  // ring type and the held flag come from registers, to keep them off the
  // write-back decision. No completion comes in the cycle after a ring is taken.
  reg iso_chan_q;
  reg held_chan_q;
  reg [15:0] chan_onehot_q;
  wire hold_done = chan_done_valid & iso_chan_q & ~chan_silent;
  assign iso_hold = hold_done & (chan_done_code == CODE_SUCCESS);
  assign iso_wait = hold_done & (chan_done_code != CODE_SUCCESS) & held_chan_q;
  wire [15:0] hold_in = iso_in | stream_in;

  localparam [2:0] LATE_IDLE = 3'd0;
  localparam [2:0] LATE_SLOT = 3'd1;
  localparam [2:0] LATE_SUM = 3'd2;
  localparam [2:0] LATE_ADDR = 3'd3;
  localparam [2:0] LATE_FORM = 3'd4;
  localparam [2:0] LATE_WRITE = 3'd5;

  reg [5:0] held_q[0:15];
  reg [31:0] held_ioc_q[0:15];
  reg [2:0] late_state_q;
  reg [15:0] late_index_q;
  reg [15:0] late_slot_q;
  reg [59:0] late_base_q;
  reg [16:0] late_low_q;

  genvar iso_ep;
  generate
    for (iso_ep = 0; iso_ep < 16; iso_ep = iso_ep + 1) begin : g_iso
      if (iso_ep <= IN_EPS) begin : g_present
        assign iso_in[iso_ep] = reg_ep_in_cfg[32*iso_ep+CFG_TYPE_LSB+:2] == EPTYPE_ISO;
      end else begin : g_absent
        assign iso_in[iso_ep] = 1'b0;
      end
    end
  endgenerate

  // Retire the held descriptors of an aborted or failing ring, and flush its
  // packets, until the channel has let the ring go
  wire [15:0] in_abort_all = {{(15 - IN_EPS) {1'b0}}, in_abort_ring};
  wire [15:0] iso_wait_ring = iso_wait ? (16'd1 << chan_ep) : 16'd0;
  // Start the retire of a failing ring a cycle after its completion first waits. The stream
  // rewind allowed in that first cycle then drops the completion before any held one is
  // written, and the restart unit refuses a rewind from the next cycle on.
  wire [15:0] retire_iso_set = hold_in & (in_abort_all | (iso_wait_ring & fail_wait_q));
  reg [15:0] retire_iso_busy;
  reg [3:0] retire_iso_pick;
  reg retire_iso_found;
  always @(*) begin
    retire_iso_pick  = 4'd0;
    retire_iso_found = 1'b0;
    for (scan = 15; scan >= 0; scan = scan - 1) begin
      retire_iso_busy[scan] = held_q[scan] != 6'd0 || (chan_active && chan_ep == scan[3:0]);
      if (retire_iso_q[scan] && held_q[scan] != 6'd0) begin
        retire_iso_pick  = scan[3:0];
        retire_iso_found = 1'b1;
      end
    end
  end

  wire late_idle = late_state_q == LATE_IDLE;
  wire report_for_retire = retire_iso_q[epb_iso_done_ep] | retire_iso_set[epb_iso_done_ep];
  wire report_take = late_idle & ~retire_iso_found & epb_iso_done_valid & ~report_for_retire;
  // A report for a ring with nothing held belongs to a descriptor already completed as aborted
  wire report_start = report_take & (held_q[epb_iso_done_ep] != 6'd0);

  // Write the oldest held descriptor of a stream ring that the host has acknowledged,
  // lowest endpoint first
  wire [15:0] stream_want = stream_in & stream_release & ~retire_iso_q;
  reg [3:0] stream_pick;
  reg stream_found;
  always @(*) begin
    stream_pick  = 4'd0;
    stream_found = 1'b0;
    for (scan = 15; scan >= 0; scan = scan - 1) begin
      if (stream_want[scan] && held_q[scan] != 6'd0) begin
        stream_pick  = scan[3:0];
        stream_found = 1'b1;
      end
    end
  end
  assign late_valid = late_state_q == LATE_WRITE;
  assign late_busy  = !late_idle;
  assign late_take  = late_valid & ~wb_busy & wb_req_ready;

  wire [4:0] late_log2 = ring_size_all[32*late_ep_q+:5];
  wire [15:0] late_mask = (late_log2 >= 5'd16) ? 16'hFFFF : ((16'd1 << late_log2) - 16'd1);
  // Ring bases are 16-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] late_base = ring_base_all[64*late_ep_q+:64];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [5:0] held_next[0:15];
  integer held_scan;
  always @(*) begin
    for (held_scan = 0; held_scan < 16; held_scan = held_scan + 1) begin
      held_next[held_scan] = stream_forget[held_scan] ? 6'd0 :
          held_q[held_scan] + {5'd0, iso_hold && chan_onehot_q[held_scan]} -
          {5'd0, late_take && late_ep_q == held_scan[3:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (held_scan = 0; held_scan < 16; held_scan = held_scan + 1) begin
        held_q[held_scan] <= 6'd0;
        held_ioc_q[held_scan] <= 32'd0;
      end
      retire_iso_q <= 16'd0;
      fail_wait_q <= 16'd0;
      iso_chan_q <= 1'b0;
      held_chan_q <= 1'b0;
      late_stream_q <= 1'b0;
      chan_onehot_q <= 16'd0;
      late_state_q <= LATE_IDLE;
      late_ep_q <= 4'd0;
      late_code_q <= CODE_SUCCESS;
      late_len_q <= 24'd0;
      late_ioc_q <= 1'b0;
      late_index_q <= 16'd0;
      late_slot_q <= 16'd0;
      late_base_q <= 60'd0;
      late_low_q <= 17'd0;
      late_addr_q <= {AXI_ADDR_W{1'b0}};
    end else begin
      retire_iso_q <= retire_iso_set | (retire_iso_q & retire_iso_busy);
      fail_wait_q  <= iso_wait_ring;

      // Count the held descriptors of each ring
      iso_chan_q <= hold_in[chan_ep];
      held_chan_q <= held_next[chan_ep] != 6'd0;
      chan_onehot_q <= 16'd1 << chan_ep;
      for (held_scan = 0; held_scan < 16; held_scan = held_scan + 1) begin
        held_q[held_scan] <= held_next[held_scan];
        if (iso_hold && chan_onehot_q[held_scan]) begin
          held_ioc_q[held_scan][dequeue_all[16*held_scan+:5]] <= chan_done_ioc;
        end
      end

      // Find the status word of the oldest held descriptor
      case (late_state_q)
        LATE_IDLE: begin
          if (retire_iso_found) begin
            late_ep_q <= retire_iso_pick;
            late_code_q <= CODE_ABORTED;
            late_len_q <= 24'd0;
            late_stream_q <= 1'b0;
            late_state_q <= LATE_SLOT;
          end else if (report_start) begin
            late_ep_q <= epb_iso_done_ep;
            late_code_q <= epb_iso_done_missed ? CODE_MISSED : CODE_SUCCESS;
            late_len_q <= epb_iso_done_missed ? 24'd0 : {13'd0, epb_iso_done_len};
            late_stream_q <= 1'b0;
            late_state_q <= LATE_SLOT;
          end else if (stream_found) begin
            late_ep_q <= stream_pick;
            late_code_q <= CODE_SUCCESS;
            late_len_q <= stream_head_len[24*stream_pick+:24];
            late_stream_q <= 1'b1;
            late_state_q <= LATE_SLOT;
          end
        end
        LATE_SLOT: begin
          late_index_q <= dequeue_all[16*late_ep_q+:16] - {10'd0, held_q[late_ep_q]};
          late_base_q  <= late_base[63:4];
          late_state_q <= LATE_SUM;
        end
        LATE_SUM: begin
          late_slot_q  <= late_index_q & late_mask;
          late_ioc_q   <= held_ioc_q[late_ep_q][late_index_q[4:0]];
          late_state_q <= LATE_ADDR;
        end
        LATE_ADDR: begin
          late_low_q   <= {1'b0, late_base_q[15:0]} + {1'b0, late_slot_q};
          late_state_q <= LATE_FORM;
        end
        LATE_FORM: begin
          late_addr_q <= {
            late_low_q[16] ? late_base_q[59:16] + 44'd1 : late_base_q[59:16],
            late_low_q[15:0],
            4'b1000
          };
          late_state_q <= LATE_WRITE;
        end
        LATE_WRITE: begin
          if (late_take) late_state_q <= LATE_IDLE;
        end
        default: late_state_q <= LATE_IDLE;
      endcase
    end
  end

  assign dma_iso_done_ready = report_take;
  // A retired stream ring's packets are dropped by the protocol layer's abort
  assign dma_iso_flush = retire_iso_q[IN_EPS:0] & iso_in[IN_EPS:0];

endmodule
