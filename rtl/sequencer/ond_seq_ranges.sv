// Staging capacity and LOAD over STORE overlap checks, one command a cycle
module ond_seq_ranges
  import ond_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          accept_i,
    input  logic          active_i,  // scan state
    input  logic    [2:0] count_i,
    input  log_n_t        log_n_i,
    // command under scan
    output logic    [2:0] select_o,
    input  opcode_e       opcode_i,
    input  addr_t         addr_i,
    input  logic    [5:0] width_i,
    // outcome
    output logic          done_o,
    output logic          fail_o,    // valid with done_o
    output logic    [2:0] index_o
);

  `include "ond_assert.svh"

  localparam int unsigned EndWidth = AxiAddrWidth + 1;
  localparam int unsigned BytesWidth = PosWidth + 7;
  localparam int unsigned TotalWidth = StagingAddrWidth + 1;

  localparam int unsigned HighWidth = EndWidth - BytesWidth;

  typedef logic [EndWidth-1:0] end_t;
  typedef logic [HighWidth-1:0] high_t;

  // HIGH INCREMENT
  // The upper bits of the end address are also needed plus one. The all-ones
  // flag of each byte is registered with the address, and the carry into a
  // byte is formed from those flags, because a plain increment was built as
  // one ripple chain across all of them.
  localparam int unsigned HighBytes = (HighWidth + 7) / 8;

  typedef logic [HighBytes-1:0] byte_flags_t;

  function automatic byte_flags_t byte_ones(high_t value);
    byte_flags_t ones;
    ones = '0;
    for (int unsigned position = 0; position < HighWidth; position++) begin
      if (position % 8 == 0) begin
        ones[position/8] = 1'b1;
      end
      ones[position/8] &= value[position];
    end
    return ones;
  endfunction

  function automatic high_t increment(high_t value, byte_flags_t ones);
    byte_flags_t byte_carry;
    high_t       result;
    logic        run;
    for (int unsigned index = 0; index < HighBytes; index++) begin
      byte_carry[index] = 1'b1;
      for (int unsigned lower = 0; lower < index; lower++) begin
        byte_carry[index] &= ones[lower];
      end
    end
    run = 1'b0;
    for (int unsigned position = 0; position < HighWidth; position++) begin
      if (position % 8 == 0) begin
        run = byte_carry[position/8];
      end
      result[position] = value[position] ^ run;
      run &= value[position];
    end
    return result;
  endfunction

  // SELECT STAGE
  // The command words are registered before the byte range is formed, and
  // the range is registered before any compare, because the end address is
  // a full-width add.
  logic    [           2:0] index_q;
  logic                     select_valid_q;
  logic    [           2:0] select_index_q;
  opcode_e                  select_opcode_q;
  addr_t                    select_addr_q;
  logic    [           5:0] select_width_q;
  logic    [BytesWidth-1:0] select_bytes_q;
  byte_flags_t              select_ones_q;
  logic                     take;

  assign take     = active_i && (index_q < count_i);
  assign select_o = index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q         <= '0;
      select_valid_q  <= 1'b0;
      select_index_q  <= '0;
      select_opcode_q <= OpInvalid;
      select_addr_q   <= '0;
      select_width_q  <= '0;
      select_bytes_q  <= '0;
      select_ones_q   <= '0;
    end else if (accept_i) begin
      index_q        <= '0;
      select_valid_q <= 1'b0;
    end else begin
      select_valid_q <= take;
      if (take) begin
        index_q         <= index_q + 3'd1;
        select_index_q  <= index_q;
        select_opcode_q <= opcode_i;
        select_addr_q   <= addr_i;
        select_ones_q   <= byte_ones(high_t'(addr_i[AxiAddrWidth-1:BytesWidth]));
        select_width_q  <= width_i;
        select_bytes_q  <= BytesWidth'(width_i) << (log_n_i - log_n_t'(3));
      end
    end
  end

  // RANGE STAGE
  // The end address adds the byte count to the low address bits only. The
  // upper bits are taken as they are or plus one in the compare stage, picked
  // by the registered low carry, so no carry reaches a wide select here.
  logic                           first_valid_q;
  logic  [                   2:0] first_index_q;
  logic                           first_load_q;
  logic                           first_store_q;
  end_t                           first_start_q;
  logic  [        BytesWidth-1:0] first_end_low_q;
  logic                           first_end_carry_q;
  high_t                          first_end_high_q;
  high_t                          first_end_next_q;
  logic  [  StagingAddrWidth-1:0] first_beats_q;
  logic  [          BytesWidth:0] low_end;

  assign low_end = {1'b0, select_addr_q[BytesWidth-1:0]} + {1'b0, select_bytes_q};


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q     <= 1'b0;
      first_index_q     <= '0;
      first_load_q      <= 1'b0;
      first_store_q     <= 1'b0;
      first_start_q     <= '0;
      first_end_low_q   <= '0;
      first_end_carry_q <= 1'b0;
      first_end_high_q  <= '0;
      first_end_next_q  <= '0;
      first_beats_q     <= '0;
    end else if (accept_i) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= select_valid_q;
      if (select_valid_q) begin
        first_index_q     <= select_index_q;
        first_load_q      <= (select_opcode_q == OpLoad);
        first_store_q     <= (select_opcode_q == OpStore);
        first_start_q     <= EndWidth'(select_addr_q);
        first_end_low_q   <= low_end[BytesWidth-1:0];
        first_end_carry_q <= low_end[BytesWidth];
        first_end_high_q  <= high_t'(select_addr_q[AxiAddrWidth-1:BytesWidth]);
        first_end_next_q  <= increment(high_t'(select_addr_q[AxiAddrWidth-1:BytesWidth]),
                                       select_ones_q);
        first_beats_q     <= store_beats(select_addr_q[LogBeatBytes-1:0], select_width_q, log_n_i);
      end
    end
  end

  // COMPARE STAGE
  // Each range compare is split at the byte count width, and the high and
  // low results are registered before they are joined, because a full-width
  // compare and the failure select did not fit in one cycle.
  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low_less;
  } split_less_t;

  function automatic split_less_t split_less(end_t left, end_t right);
    split_less_t result;
    result.high_less  = left[EndWidth-1:BytesWidth] < right[EndWidth-1:BytesWidth];
    result.high_equal = left[EndWidth-1:BytesWidth] == right[EndWidth-1:BytesWidth];
    result.low_less   = left[BytesWidth-1:0] < right[BytesWidth-1:0];
    return result;
  endfunction

  function automatic logic joined_less(split_less_t result);
    return result.high_less || (result.high_equal && result.low_less);
  endfunction

  logic        [MaxCommands-1:0] store_valid_q;
  end_t        [MaxCommands-1:0] store_start_q;
  end_t        [MaxCommands-1:0] store_end_q;
  logic        [ TotalWidth-1:0] total_q;
  logic        [ TotalWidth-1:0] total_next;
  end_t                          first_end;
  split_less_t [MaxCommands-1:0] start_below;  // this start below a store's end
  split_less_t [MaxCommands-1:0] store_below;  // a store's start below this end

  assign total_next = total_q + TotalWidth'(first_beats_q);
  assign first_end = {first_end_carry_q ? first_end_next_q : first_end_high_q, first_end_low_q};

  always_comb begin
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      start_below[index] = split_less(first_start_q, store_end_q[index]);
      store_below[index] = split_less(store_start_q[index], first_end);
    end
  end

  logic                          compare_valid_q;
  logic        [            2:0] compare_index_q;
  logic                          compare_load_q;
  logic                          compare_capacity_q;  // store over the staging capacity
  logic        [MaxCommands-1:0] compare_stores_q;
  split_less_t [MaxCommands-1:0] start_below_q;
  split_less_t [MaxCommands-1:0] store_below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q      <= '0;
      store_start_q      <= '0;
      store_end_q        <= '0;
      total_q            <= '0;
      compare_valid_q    <= 1'b0;
      compare_index_q    <= '0;
      compare_load_q     <= 1'b0;
      compare_capacity_q <= 1'b0;
      compare_stores_q   <= '0;
      start_below_q      <= '0;
      store_below_q      <= '0;
    end else if (accept_i) begin
      store_valid_q   <= '0;
      total_q         <= '0;
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= first_valid_q;
      if (first_valid_q) begin
        compare_index_q    <= first_index_q;
        compare_load_q     <= first_load_q;
        compare_capacity_q <= first_store_q && (total_next > TotalWidth'(StagingBeats));
        compare_stores_q   <= store_valid_q;
        start_below_q      <= start_below;
        store_below_q      <= store_below;
        if (first_store_q) begin
          store_valid_q[first_index_q] <= 1'b1;
          store_start_q[first_index_q] <= first_start_q;
          store_end_q[first_index_q]   <= first_end;
          total_q                      <= total_next;
        end
      end
    end
  end

  // DECISION STAGE
  logic overlap;
  logic fail_q;
  logic [2:0] fail_index_q;

  always_comb begin
    overlap = 1'b0;
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      if (compare_stores_q[index] && joined_less(start_below_q[index])
          && joined_less(store_below_q[index])) begin
        overlap = compare_load_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q       <= 1'b0;
      fail_index_q <= '0;
    end else if (accept_i) begin
      fail_q       <= 1'b0;
      fail_index_q <= '0;
    end else if (compare_valid_q && !fail_q && (overlap || compare_capacity_q)) begin
      fail_q       <= 1'b1;
      fail_index_q <= compare_index_q;
    end
  end

  assign done_o = active_i && (index_q == count_i) && !select_valid_q && !first_valid_q
      && !compare_valid_q;
  assign fail_o = fail_q;
  assign index_o = fail_index_q;

  // ASSERTIONS
  `OND_ASSERT(RangesIndexBound, active_i |-> (index_q <= count_i))
  `OND_ASSERT(RangesInOrder, select_valid_q |-> (select_index_q == index_q - 3'd1))
  `OND_ASSERT_KNOWN(RangesDoneKnown, active_i, {done_o, fail_o})

endmodule
