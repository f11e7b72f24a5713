// Store staging: pack copies, staging RAM with SECDED and the list of staged STOREs
`include "ond_assert.svh"

module ond_dma_stage
  import ond_pkg::*;
#(
    localparam int unsigned BitCountWidth = PosWidth + 1 + 6,
    localparam int unsigned BeatCountWidth = BitCountWidth - 3 - LogBeatBytes + 1,
    localparam int unsigned WordWidth = AxiDataWidth + AxiStrbWidth,
    localparam int unsigned CodeWidth = WordWidth + ecc_width(WordWidth),
    localparam int unsigned EntryIndexWidth = $clog2(MaxCommands + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // staging of one STORE
    input  logic                            clear_i,             // forget every staged STORE
    input  logic                            start_i,
    input  xfer_req_t                       req_i,
    input  logic                            running_i,           // store running, no abort
    input  logic                            group_valid_i,
    input  coef_t     [       NumLanes-1:0] group_data_i,
    input  logic      [       NumLanes-1:0] group_poison_i,
    output logic                            group_take_o,
    output logic                            complete_o,          // every beat staged
    output logic                            store_bad_o,         // this STORE had a detection
    output logic                            staged_bad_o,        // some staged STORE had one
    output logic                            write_o,             // staging write this cycle
    output logic                            dup_error_o,
    // staged list, read by the commit
    output logic      [EntryIndexWidth-1:0] entries_o,
    output logic      [EntryIndexWidth-1:0] entries_copy_o,
    input  logic      [                2:0] entry_index_i,
    output xfer_req_t                       entry_o,
    output xfer_req_t                       entry_copy_o,
    input  logic      [                2:0] start_index_i,
    output xfer_req_t                       start_entry_o,       // registered
    output xfer_req_t                       start_entry_copy_o,
    // staged beats in order, read by the commit
    input  logic                            read_start_i,
    input  logic                            read_enable_i,
    output logic                            beat_valid_o,
    output logic      [      WordWidth-1:0] beat_word_o,         // {strobes, data}
    output logic                            beat_double_o,
    input  logic                            beat_pop_i,
    output logic                            read_done_o,         // every staged beat read
    output logic                            pointer_error_o
);

  localparam int unsigned GroupCountWidth = PosWidth + 1;
  localparam int unsigned FillWidth = $clog2(AxiDataWidth + NumLanes * RawWidth + 1);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  typedef logic [GroupCountWidth-1:0] group_count_t;
  typedef logic [FillWidth-1:0] fill_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [StagingAddrWidth-1:0] stage_addr_t;

  // GROUP STAGE
  logic         write_valid_q;
  logic         ram_write_q;
  logic         group_valid_q;
  group_count_t groups_total_q;
  group_count_t groups_loaded_q;
  group_count_t groups_pushed_q;
  logic         group_push;
  logic         beat_emit;
  fill_t        pack_fill;

  assign beat_emit = running_i
      && ((pack_fill >= fill_t'(AxiDataWidth))
          || ((groups_pushed_q == groups_total_q) && (pack_fill != '0)));
  assign group_push = running_i && group_valid_q
      && ((pack_fill < fill_t'(AxiDataWidth)) || beat_emit);
  assign group_take_o = running_i && group_valid_i && (!group_valid_q || group_push)
      && (groups_loaded_q != groups_total_q);
  assign complete_o = (groups_pushed_q == groups_total_q) && (pack_fill == '0) && !group_valid_q
      && !write_valid_q && !ram_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q   <= 1'b0;
      groups_total_q  <= '0;
      groups_loaded_q <= '0;
      groups_pushed_q <= '0;
    end else if (start_i) begin
      group_valid_q   <= 1'b0;
      groups_total_q  <= group_count_t'(req_i.count >> LogNumLanes);
      groups_loaded_q <= '0;
      groups_pushed_q <= '0;
    end else begin
      if (!running_i) begin
        group_valid_q <= 1'b0;
      end else if (group_take_o) begin
        group_valid_q <= 1'b1;
      end else if (group_push) begin
        group_valid_q <= 1'b0;
      end
      if (group_take_o) begin
        groups_loaded_q <= groups_loaded_q + group_count_t'(1);
      end
      if (group_push) begin
        groups_pushed_q <= groups_pushed_q + group_count_t'(1);
      end
    end
  end

  // PACK (two copies)
  fill_t                          pack_fill_copy;
  beat_count_t                    pack_beats;
  beat_count_t                    pack_beats_copy;
  logic        [AxiDataWidth-1:0] pack_data;
  logic        [AxiDataWidth-1:0] pack_data_copy;
  logic        [AxiStrbWidth-1:0] pack_strb;
  logic        [AxiStrbWidth-1:0] pack_strb_copy;
  logic                           pack_poison;
  logic                           pack_poison_copy;
  logic                           pack_last;
  logic                           pack_last_copy;
  logic                           pack_mismatch;

  ond_dma_pack #(
      .Invert(1'b0)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .offset_i     (req_i.addr[LogBeatBytes-1:0]),
      .width_i      (req_i.width),
      .count_i      (req_i.count),
      .load_i       (group_take_o),
      .data_i       (group_data_i),
      .poison_i     (group_poison_i),
      .push_i       (group_push),
      .emit_i       (beat_emit),
      .fill_o       (pack_fill),
      .beats_o      (pack_beats),
      .beat_data_o  (pack_data),
      .beat_strb_o  (pack_strb),
      .beat_poison_o(pack_poison),
      .beat_last_o  (pack_last)
  );

  ond_dma_pack #(
      .Invert(1'b1)
  ) u_pack_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .offset_i     (req_i.addr[LogBeatBytes-1:0]),
      .width_i      (req_i.width),
      .count_i      (req_i.count),
      .load_i       (group_take_o),
      .data_i       (group_data_i),
      .poison_i     (group_poison_i),
      .push_i       (group_push),
      .emit_i       (beat_emit),
      .fill_o       (pack_fill_copy),
      .beats_o      (pack_beats_copy),
      .beat_data_o  (pack_data_copy),
      .beat_strb_o  (pack_strb_copy),
      .beat_poison_o(pack_poison_copy),
      .beat_last_o  (pack_last_copy)
  );

  assign pack_mismatch = (pack_data != pack_data_copy) || (pack_strb != pack_strb_copy)
      || (pack_last != pack_last_copy) || (pack_fill != pack_fill_copy)
      || (pack_beats != pack_beats_copy);

  // STAGED LIST COUNT (two copies, the second inverted)
  // The copies are compared in every cycle, so a flip is reported while the
  // job still runs and is retried, long before the commit reads the list.
  logic [EntryIndexWidth-1:0] entries_q;
  logic [EntryIndexWidth-1:0] entries_copy_q;
  logic                       entries_mismatch;
  logic                       entries_mismatch_q;

  assign entries_mismatch = (entries_q != ~entries_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_mismatch_q <= 1'b0;
    end else begin
      entries_mismatch_q <= entries_mismatch;
    end
  end

  // STAGING WRITE
  // Each packed beat is registered before it is encoded and written, to keep
  // the pack logic and the encoder out of one cycle. The beat of the second
  // pack is registered as well and both are compared at the write, so a flip
  // of either register never reaches staging unseen. The write pointer is
  // kept in two copies, the second inverted.
  logic        [AxiDataWidth-1:0] write_data_q;
  logic        [AxiStrbWidth-1:0] write_strb_q;
  logic        [AxiDataWidth-1:0] write_data_copy_q;  // inverted
  logic        [AxiStrbWidth-1:0] write_strb_copy_q;  // inverted
  logic                           write_mismatch;
  stage_addr_t                    write_ptr_q;
  stage_addr_t                    write_ptr_copy_q;
  logic                           write_full;
  logic                           write_ptr_mismatch;
  logic        [   CodeWidth-1:0] write_code;
  logic                           store_bad_q;
  beat_count_t                    beats_written_q;
  logic                           count_bad;
  logic                           staged_bad_q;
  logic                           beat_bad;
  logic        [   CodeWidth-1:0] ram_code_q;
  stage_addr_t                    ram_address_q;
  logic                           ram_address_bad;

  assign write_full = (write_ptr_q >= stage_addr_t'(StagingBeats));
  assign write_ptr_mismatch = (write_ptr_q != ~write_ptr_copy_q);
  assign write_o = write_valid_q && !write_full;
  assign write_mismatch = write_valid_q
      && ((write_data_q != ~write_data_copy_q) || (write_strb_q != ~write_strb_copy_q));
  // A STORE must have written exactly the beats that both pack copies
  // counted, and nothing may be written outside a STORE.
  assign count_bad = running_i && complete_o
      && ((beats_written_q != pack_beats) || (beats_written_q != pack_beats_copy));
  assign beat_bad = (beat_emit && (pack_mismatch || pack_poison || pack_poison_copy))
      || (write_valid_q && (write_full || write_ptr_mismatch || !running_i)) || count_bad
      || write_mismatch || ram_address_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q     <= 1'b0;
      write_data_q      <= '0;
      write_strb_q      <= '0;
      write_data_copy_q <= '1;
      write_strb_copy_q <= '1;
    end else begin
      write_valid_q <= beat_emit;
      if (beat_emit) begin
        write_data_q      <= pack_data;
        write_strb_q      <= pack_strb;
        write_data_copy_q <= ~pack_data_copy;
        write_strb_copy_q <= ~pack_strb_copy;
      end
    end
  end

  ond_secded_enc #(
      .DataWidth(WordWidth)
  ) u_write_enc (
      .data_i({write_strb_q, write_data_q}),
      .code_o(write_code)
  );

  // The encoded beat is registered once more in front of the macros, because
  // the encoder's trees and the macro pins do not fit in one cycle after the
  // beat register. The RAM write lands a cycle after the pointer moves, and
  // the beat count follows the RAM write, so a lost or extra write shows in
  // the count check. Its address must be the one the pointer just left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q   <= 1'b0;
      ram_code_q    <= '0;
      ram_address_q <= '0;
    end else begin
      ram_write_q <= write_o && !clear_i;
      if (write_o) begin
        ram_code_q    <= write_code;
        ram_address_q <= write_ptr_q;
      end
    end
  end

  assign ram_address_bad = ram_write_q && (ram_address_q != write_ptr_q - stage_addr_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q      <= '0;
      write_ptr_copy_q <= '1;
      store_bad_q      <= 1'b0;
      beats_written_q  <= '0;
      staged_bad_q     <= 1'b0;
    end else begin
      if (clear_i) begin
        write_ptr_q      <= '0;
        write_ptr_copy_q <= '1;
      end else if (write_o) begin
        write_ptr_q      <= write_ptr_q + stage_addr_t'(1);
        write_ptr_copy_q <= ~(~write_ptr_copy_q + stage_addr_t'(1));
      end
      if (start_i) begin
        store_bad_q     <= 1'b0;
        beats_written_q <= '0;
      end else begin
        if (beat_bad) begin
          store_bad_q <= 1'b1;
        end
        if (ram_write_q) begin
          beats_written_q <= beats_written_q + beat_count_t'(1);
        end
      end
      if (clear_i) begin
        staged_bad_q <= 1'b0;
      end else if (beat_bad) begin
        staged_bad_q <= 1'b1;
      end
    end
  end

  assign store_bad_o = store_bad_q || count_bad;
  assign staged_bad_o = staged_bad_q || write_ptr_mismatch || entries_mismatch;
  assign dup_error_o  = (beat_emit && pack_mismatch) || write_mismatch || ram_address_bad
      || (entries_mismatch && !entries_mismatch_q);

  // STAGING RAM
  stage_addr_t                 read_ptr_q;
  stage_addr_t                 read_ptr_copy_q;
  logic                        read_issue;
  logic        [CodeWidth-1:0] read_code;

  ond_ram_1r1w #(
      .Width    (CodeWidth),
      .Depth    (StagingBeats),
      .AddrWidth(StagingAddrWidth)
  ) u_staging (
      .clk_i    (clk_i),
      .rd_en_i  (read_issue),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(read_code),
      .wr_en_i  (ram_write_q && !clear_i),
      .wr_addr_i(ram_address_q),
      .wr_data_i(ram_code_q)
  );

  // STAGED LIST (two copies, the second inverted)
  // One more entry than MaxCommands, never written, so that every index
  // reads a reset value.
  xfer_req_t [MaxCommands:0] list_q;
  xfer_req_t [MaxCommands:0] list_copy_q;
  logic                      list_add;

  assign list_add = start_i && (req_i.kind == XferStore)
      && (entries_q < EntryIndexWidth'(MaxCommands));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q      <= '0;
      entries_copy_q <= '1;
      list_q         <= '0;
      list_copy_q    <= '1;
    end else if (clear_i) begin
      entries_q      <= '0;
      entries_copy_q <= '1;
    end else if (list_add) begin
      entries_q                                       <= entries_q + EntryIndexWidth'(1);
      entries_copy_q                                  <= ~(~entries_copy_q + EntryIndexWidth'(1));
      list_q[entries_q[$clog2(MaxCommands)-1:0]]      <= req_i;
      list_copy_q[entries_q[$clog2(MaxCommands)-1:0]] <= ~req_i;
    end
  end

  assign entries_o      = entries_q;
  assign entries_copy_o = ~entries_copy_q;
  assign entry_o        = list_q[entry_index_i];
  assign entry_copy_o   = ~list_copy_q[entry_index_i];

  // The entry that starts the burst generators is selected a cycle ahead
  // and registered in both copies, so the list select does not reach the
  // generators.
  xfer_req_t start_entry_q;
  xfer_req_t start_entry_copy_q;  // inverted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_entry_q      <= '0;
      start_entry_copy_q <= '1;
    end else begin
      start_entry_q      <= list_q[start_index_i];
      start_entry_copy_q <= list_copy_q[start_index_i];
    end
  end

  assign start_entry_o      = start_entry_q;
  assign start_entry_copy_o = ~start_entry_copy_q;

  // STAGING READ
  // Reads run ahead of the W channel into a short queue, enough to cover the
  // RAM latency without a path from WREADY to the RAM enable.
  logic                          read_pending_q;
  logic                          prefetch_empty;
  logic                          prefetch_full;
  logic [         CodeWidth-1:0] prefetch_head;
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic                          read_ptr_mismatch;
  logic                          beat_single;
  logic                          prefetch_error;

  // The read side takes an outside clear a cycle late, to keep the abort
  // path from the sequencer off the pointer registers. Reads run only inside
  // a commit, which an outside clear never meets, so the cycle is not seen.
  logic                          read_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_clear_q <= 1'b0;
    end else begin
      read_clear_q <= clear_i;
    end
  end

  assign read_ptr_mismatch = (read_ptr_q != ~read_ptr_copy_q);
  assign read_issue = read_enable_i && (read_ptr_q < write_ptr_q)
      && ((PrefetchCountWidth + 1)'(prefetch_count) + (PrefetchCountWidth + 1)'(read_pending_q)
          < (PrefetchCountWidth + 1)'(PrefetchDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q      <= '0;
      read_ptr_copy_q <= '1;
      read_pending_q  <= 1'b0;
    end else if (read_start_i || read_clear_q) begin
      read_ptr_q      <= '0;
      read_ptr_copy_q <= '1;
      read_pending_q  <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_issue) begin
        read_ptr_q      <= read_ptr_q + stage_addr_t'(1);
        read_ptr_copy_q <= ~(~read_ptr_copy_q + stage_addr_t'(1));
      end
    end
  end

  ond_dma_queue #(
      .Width(CodeWidth),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(read_start_i || read_clear_q),
      .push_i (read_pending_q),
      .data_i (read_code),
      .pop_i  (beat_pop_i),
      .data_o (prefetch_head),
      .empty_o(prefetch_empty),
      .full_o (prefetch_full),
      .count_o(prefetch_count),
      .error_o(prefetch_error)
  );

  ond_secded_dec #(
      .DataWidth(WordWidth)
  ) u_read_dec (
      .code_i  (prefetch_head),
      .data_o  (beat_word_o),
      .single_o(beat_single),
      .double_o(beat_double_o)
  );

  assign beat_valid_o = !prefetch_empty;
  assign read_done_o = (read_ptr_q == write_ptr_q) && !read_pending_q && prefetch_empty;
  assign pointer_error_o = read_ptr_mismatch || write_ptr_mismatch || prefetch_error;

  // ASSERTIONS
  `OND_ASSERT(StagingWriteInRange, write_o |-> (write_ptr_q < stage_addr_t'(StagingBeats)))
  `OND_ASSERT(StagingReadInRange, read_issue |-> (read_ptr_q < stage_addr_t'(StagingBeats)))
  `OND_ASSERT(StagingReadBehindWrite, !read_clear_q |-> (read_ptr_q <= write_ptr_q))
  `OND_ASSERT(NoReadAcrossClear, (clear_i || read_clear_q) |-> !read_enable_i)
  `OND_ASSERT(StagingRamWriteFollowsPointer, !ram_address_bad)
  `OND_ASSERT(PrefetchNoOverflow, read_pending_q |-> (!prefetch_full || beat_pop_i))
  `OND_ASSERT(PrefetchPopValid, beat_pop_i |-> !prefetch_empty)
  `OND_ASSERT(ListStartOnlyWhenRoom,
              (start_i && req_i.kind == XferStore) |-> (entries_q < EntryIndexWidth'(MaxCommands)))
  `OND_COVER(StagingSingleCorrected, beat_pop_i && beat_single)

endmodule
