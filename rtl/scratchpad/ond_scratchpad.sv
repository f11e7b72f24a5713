// Slot banks with the conflict-free bank map, SECDED and residue generation
`include "ond_assert.svh"

module ond_scratchpad
  import ond_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // read groups and their check copies, data ReadLatency cycles later
  input  sp_req_t                    rd_x_i,
  input  sp_req_t                    rd_y_i,
  input  sp_req_t                    rd_w_i,
  input  sp_req_t                    rd_x_check_i,
  input  sp_req_t                    rd_y_check_i,
  input  sp_req_t                    rd_w_check_i,
  output operand_t [   NumLanes-1:0] rd_x_data_o,
  output operand_t [   NumLanes-1:0] rd_y_data_o,
  output operand_t [   NumLanes-1:0] rd_w_data_o,
  // write groups for lane outputs 0 and 1, with the data of the same cycle
  input  sp_req_t                    wr0_i,
  input  sp_req_t                    wr1_i,
  input  sp_req_t                    wr0_check_i,
  input  sp_req_t                    wr1_check_i,
  input  operand_t [   NumLanes-1:0] wr0_data_i,
  input  operand_t [   NumLanes-1:0] wr1_data_i,
  input  logic                       block_writes_i,  // from the job's first error, also stops the ECC reports
  // zero every bank of the slots in the mask
  input  logic                       scrub_valid_i,
  input  logic     [            7:0] scrub_slots_i,
  output logic                       scrub_busy_o,
  // detectors
  output logic                       err_ecc_o,
  output logic     [            7:0] err_ecc_slots_o,
  output logic                       err_counter_o,
  output logic     [LogNumLanes+2:0] ecc_corrected_o
);

  localparam int unsigned NumReadGroups = 3;
  localparam int unsigned NumWriteGroups = 2;
  localparam int unsigned NumCopies = 2;  // primary, check
  localparam int unsigned NumWriteSources = NumWriteGroups * NumLanes;
  localparam int unsigned MaxSlots = 8;
  localparam int unsigned CountWidth = LogNumLanes + 3;

  typedef logic [LogBanksPerSlot-1:0] bank_t;
  typedef logic [BankAddrWidth-1:0] word_t;
  typedef logic [SlotWordWidth-1:0] code_t;

  // Lanes of one group after bit reversal and the bank map
  typedef struct packed {
    slot_id_t             slot;
    logic [NumLanes-1:0]  lane_en;
    bank_t [NumLanes-1:0] bank;
    word_t [NumLanes-1:0] word;
  } lane_map_t;

  // Steering of one group once the words have left the banks
  typedef struct packed {
    slot_id_t             slot;
    logic [NumLanes-1:0]  lane_en;
    bank_t [NumLanes-1:0] bank;
  } lane_select_t;

  typedef struct packed {
    coef_t    value;
    residue_t residue;
    logic     corrected;
    logic     uncorrectable;
  } decoded_t;

  function automatic lane_map_t map_request(sp_req_t request);
    lane_map_t map;
    pos_t      position;
    map.slot    = request.slot;
    map.lane_en = request.valid ? request.lane_en : '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      position = request.reverse ? bit_reverse(request.pos[lane], request.log_n) :
          request.pos[lane];
      map.bank[lane] = bank_of(position);
      map.word[lane] = word_of(position);
    end
    return map;
  endfunction

  // Copies differ in an enabled lane's bank or word, or in the lanes or slot
  function automatic logic maps_differ(lane_map_t primary, lane_map_t check);
    logic differ;
    differ = primary.lane_en != check.lane_en
        || (primary.lane_en != '0 && primary.slot != check.slot);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (primary.lane_en[lane]
          && (primary.bank[lane] != check.bank[lane] || primary.word[lane] != check.word[lane])) begin
        differ = 1'b1;
      end
    end
    return differ;
  endfunction

  // BANKS
  logic  rd_en  [NumSlots][BanksPerSlot];
  word_t rd_addr[NumSlots][BanksPerSlot];
  code_t rd_code[NumSlots][BanksPerSlot];
  logic  wr_en  [NumSlots][BanksPerSlot];
  word_t wr_addr[NumSlots][BanksPerSlot];
  code_t wr_code[NumSlots][BanksPerSlot];

  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    for (genvar bank = 0; bank < BanksPerSlot; bank++) begin : gen_bank
      ond_ram_1r1w #(
        .Width    (SlotWordWidth),
        .Depth    (BankDepth),
        .AddrWidth(BankAddrWidth),
        .UseMacro (1'b1)
      ) u_bank (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en[slot][bank]),
        .rd_addr_i(rd_addr[slot][bank]),
        .rd_data_o(rd_code[slot][bank]),
        .wr_en_i  (wr_en[slot][bank]),
        .wr_addr_i(wr_addr[slot][bank]),
        .wr_data_i(wr_code[slot][bank])
      );
    end
  end

  // READ STAGE 1: MAP
  sp_req_t   rd_request[NumReadGroups][NumCopies];
  lane_map_t rd_map_q  [NumReadGroups][NumCopies];

  assign rd_request[0][0] = rd_x_i;
  assign rd_request[1][0] = rd_y_i;
  assign rd_request[2][0] = rd_w_i;
  assign rd_request[0][1] = rd_x_check_i;
  assign rd_request[1][1] = rd_y_check_i;
  assign rd_request[2][1] = rd_w_check_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_map_q[group][copy] <= '0;
        end
      end
    end else begin
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_map_q[group][copy] <= map_request(rd_request[group][copy]);
        end
      end
    end
  end

  // READ STAGE 2: PORT COMPARE AND BANK READ
  logic                      rd_port_en       [    NumCopies][    NumSlots] [BanksPerSlot];
  word_t                     rd_port_word     [    NumCopies][    NumSlots] [BanksPerSlot];
  logic                      rd_port_hit      [NumReadGroups][    NumSlots] [BanksPerSlot];
  logic                      rd_port_differ   [     NumSlots][BanksPerSlot];
  logic  [NumReadGroups-1:0] rd_port_poison;
  logic                      rd_port_mismatch;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_port_en[copy][slot][bank]   = 1'b0;
          rd_port_word[copy][slot][bank] = '0;
        end
        for (int unsigned group = 0; group < NumReadGroups; group++) begin
          rd_port_hit[group][slot][bank] = 1'b0;
          for (int unsigned copy = 0; copy < NumCopies; copy++) begin
            for (int unsigned lane = 0; lane < NumLanes; lane++) begin
              if (rd_map_q[group][copy].lane_en[lane]
                  && rd_map_q[group][copy].slot == slot_id_t'(slot)
                  && rd_map_q[group][copy].bank[lane] == bank_t'(bank)) begin
                rd_port_en[copy][slot][bank] = 1'b1;
                rd_port_word[copy][slot][bank] |= rd_map_q[group][copy].word[lane];
                rd_port_hit[group][slot][bank] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // Ports are compared as well as lanes, because a shared read merges the
  // words of several lanes into one address.
  always_comb begin
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_port_poison[group] = maps_differ(rd_map_q[group][0], rd_map_q[group][1]);
    end
    rd_port_mismatch = |rd_port_poison;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        rd_port_differ[slot][bank] = rd_port_en[0][slot][bank] != rd_port_en[1][slot][bank]
            || rd_port_word[0][slot][bank] != rd_port_word[1][slot][bank];
        rd_port_mismatch |= rd_port_differ[slot][bank];
        for (int unsigned group = 0; group < NumReadGroups; group++) begin
          rd_port_poison[group] |= rd_port_differ[slot][bank] && rd_port_hit[group][slot][bank];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        rd_en[slot][bank]   = rd_port_en[0][slot][bank];
        rd_addr[slot][bank] = rd_port_word[0][slot][bank];
      end
    end
  end

  lane_select_t                     rd_select_2_q  [NumReadGroups][   NumCopies];
  logic         [NumReadGroups-1:0] rd_poison_2_q;
  logic         [     NumSlots-1:0] rd_slot_hot_2_q[NumReadGroups][BanksPerSlot];  // primary slot

  // The slot select is decoded here and held once per bank, to keep the slot
  // compare off the decoder inputs. Every copy is checked against the check
  // slot in stage 3, and resets to slot 0 to agree with rd_select_2_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_select_2_q[group][copy] <= '0;
        end
        for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
          rd_slot_hot_2_q[group][bank] <= NumSlots'(1);
        end
      end
      rd_poison_2_q <= '0;
    end else begin
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_select_2_q[group][copy].slot    <= rd_map_q[group][copy].slot;
          rd_select_2_q[group][copy].lane_en <= rd_map_q[group][copy].lane_en;
          rd_select_2_q[group][copy].bank    <= rd_map_q[group][copy].bank;
        end
        for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
          for (int unsigned slot = 0; slot < NumSlots; slot++) begin
            rd_slot_hot_2_q[group][bank][slot] <= rd_map_q[group][0].slot == slot_id_t'(slot);
          end
        end
      end
      rd_poison_2_q <= rd_port_poison;
    end
  end

  // READ STAGE 3: SLOT SELECT, DECODE AND RESIDUE
  code_t                        rd_slot_code     [NumReadGroups][BanksPerSlot];
  decoded_t                     rd_decoded       [NumReadGroups][BanksPerSlot];
  logic     [NumReadGroups-1:0] rd_slot_mismatch;

  always_comb begin
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_slot_mismatch[group] = rd_select_2_q[group][0].slot != rd_select_2_q[group][1].slot;
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        rd_slot_code[group][bank] = '0;
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          if (rd_slot_hot_2_q[group][bank][slot]
              != (rd_select_2_q[group][1].slot == slot_id_t'(slot))) begin
            rd_slot_mismatch[group] = 1'b1;
          end
          if (rd_slot_hot_2_q[group][bank][slot]) begin
            rd_slot_code[group][bank] |= rd_code[slot][bank];
          end
        end
      end
    end
  end

  for (genvar group = 0; group < NumReadGroups; group++) begin : gen_read_group
    for (genvar bank = 0; bank < BanksPerSlot; bank++) begin : gen_read_bank
      coef_t    value;
      residue_t residue;
      logic     corrected;
      logic     uncorrectable;

      ond_secded_dec #(
        .DataWidth(CoefWidth),
        .CodeWidth(SlotWordWidth)
      ) u_decode (
        .code_i  (rd_slot_code[group][bank]),
        .data_o  (value),
        .single_o(corrected),
        .double_o(uncorrectable)
      );

      ond_residue #(
        .Width(CoefWidth)
      ) u_residue (
        .value_i  (value),
        .residue_o(residue)
      );

      assign rd_decoded[group][bank] = '{
              value: value,
              residue: residue,
              corrected: corrected,
              uncorrectable: uncorrectable
          };
    end
  end

  lane_select_t                     rd_select_3_q [NumReadGroups][   NumCopies];
  logic         [NumReadGroups-1:0] rd_poison_3_q;
  decoded_t                         rd_decoded_3_q[NumReadGroups][BanksPerSlot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          rd_select_3_q[group][copy] <= '0;
        end
      end
      rd_poison_3_q <= '0;
    end else begin
      rd_select_3_q <= rd_select_2_q;
      rd_poison_3_q <= rd_poison_2_q | rd_slot_mismatch;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_decoded_3_q <= rd_decoded;
  end

  // READ STAGE 4: BANK TO LANE CROSSBAR
  operand_t [NumReadGroups-1:0][NumLanes-1:0] rd_lane_d;
  operand_t [NumReadGroups-1:0][NumLanes-1:0] rd_lane_q;
  logic     [NumReadGroups-1:0]               rd_select_mismatch;
  logic     [   CountWidth-1:0]               rd_corrected;
  logic                                       rd_double;
  logic     [     MaxSlots-1:0]               rd_double_slots;

  always_comb begin
    rd_corrected    = '0;
    rd_double       = 1'b0;
    rd_double_slots = '0;
    for (int unsigned group = 0; group < NumReadGroups; group++) begin
      rd_select_mismatch[group] = rd_select_3_q[group][0].lane_en != rd_select_3_q[group][1].lane_en
          || rd_select_3_q[group][0].bank != rd_select_3_q[group][1].bank;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        decoded_t word;
        word = rd_decoded_3_q[group][rd_select_3_q[group][0].bank[lane]];
        rd_lane_d[group][lane] = '0;
        if (rd_select_3_q[group][0].lane_en[lane]) begin
          rd_lane_d[group][lane].value   = word.value;
          rd_lane_d[group][lane].residue = word.residue;
          rd_lane_d[group][lane].poison  = word.uncorrectable;
          rd_corrected += CountWidth'(word.corrected);
          if (word.uncorrectable) begin
            rd_double = 1'b1;
            rd_double_slots[rd_select_3_q[group][0].slot] = 1'b1;
          end
        end
        if (rd_poison_3_q[group] || rd_select_mismatch[group]) begin
          rd_lane_d[group][lane].poison = 1'b1;
        end
      end
    end
  end

  logic [  MaxSlots-1:0] ecc_slots_q;
  logic [CountWidth-1:0] ecc_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lane_q       <= '0;
      err_ecc_o       <= 1'b0;
      ecc_slots_q     <= '0;
      ecc_corrected_q <= '0;
    end else begin
      rd_lane_q       <= rd_lane_d;
      err_ecc_o       <= rd_double;
      ecc_slots_q     <= rd_double_slots;
      ecc_corrected_q <= rd_corrected;
    end
  end

  // ECC REPORTS
  // Reports stop once the job has its first error, because a read whose
  // request was hit can return a word of a slot that the request never named.
  // The double-error detector itself is never gated.
  assign err_ecc_slots_o = block_writes_i ? '0 : ecc_slots_q;
  assign ecc_corrected_o = block_writes_i ? '0 : ecc_corrected_q;

  assign rd_x_data_o = rd_lane_q[0];
  assign rd_y_data_o = rd_lane_q[1];
  assign rd_w_data_o = rd_lane_q[2];

  // WRITE STAGE 1: MAP AND ENCODE
  sp_req_t                  wr_request    [NumWriteGroups] [NumCopies];
  operand_t  [NumLanes-1:0] wr_data       [NumWriteGroups];
  code_t                    wr_lane_code  [NumWriteGroups] [ NumLanes];
  lane_map_t                wr_map_q      [NumWriteGroups] [NumCopies];
  code_t                    wr_lane_code_q[NumWriteGroups] [ NumLanes];
  logic                     wr_block_q;

  assign wr_request[0][0] = wr0_i;
  assign wr_request[1][0] = wr1_i;
  assign wr_request[0][1] = wr0_check_i;
  assign wr_request[1][1] = wr1_check_i;
  assign wr_data[0]       = wr0_data_i;
  assign wr_data[1]       = wr1_data_i;

  for (genvar group = 0; group < NumWriteGroups; group++) begin : gen_write_group
    for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_write_lane
      ond_secded_enc #(
        .DataWidth(CoefWidth),
        .CodeWidth(SlotWordWidth)
      ) u_encode (
        .data_i(wr_data[group][lane].value),
        .code_o(wr_lane_code[group][lane])
      );
    end
  end

  // A poisoned lane is dropped from both copies and cannot show as a mismatch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          wr_map_q[group][copy] <= '0;
        end
      end
      wr_block_q <= 1'b0;
    end else begin
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          lane_map_t map;
          map = map_request(wr_request[group][copy]);
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            if (wr_data[group][lane].poison) begin
              map.lane_en[lane] = 1'b0;
            end
          end
          wr_map_q[group][copy] <= map;
        end
      end
      wr_block_q <= block_writes_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_lane_code_q <= wr_lane_code;
  end

  // WRITE STAGE 2: PORT COMPARE, SCRUB AND BANK WRITE
  logic                        wr_port_en    [NumCopies][NumSlots][BanksPerSlot];
  word_t                       wr_port_word  [NumCopies][NumSlots][BanksPerSlot];
  logic  [NumWriteSources-1:0] wr_port_source[NumCopies][NumSlots][BanksPerSlot];
  logic                        wr_mismatch;
  code_t                       scrub_code;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        for (int unsigned copy = 0; copy < NumCopies; copy++) begin
          wr_port_en[copy][slot][bank]     = 1'b0;
          wr_port_word[copy][slot][bank]   = '0;
          wr_port_source[copy][slot][bank] = '0;
          for (int unsigned group = 0; group < NumWriteGroups; group++) begin
            for (int unsigned lane = 0; lane < NumLanes; lane++) begin
              if (wr_map_q[group][copy].lane_en[lane]
                  && wr_map_q[group][copy].slot == slot_id_t'(slot)
                  && wr_map_q[group][copy].bank[lane] == bank_t'(bank)) begin
                wr_port_en[copy][slot][bank] = 1'b1;
                wr_port_word[copy][slot][bank] |= wr_map_q[group][copy].word[lane];
                wr_port_source[copy][slot][bank][group*NumLanes+lane] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    wr_mismatch = 1'b0;
    for (int unsigned group = 0; group < NumWriteGroups; group++) begin
      wr_mismatch |= maps_differ(wr_map_q[group][0], wr_map_q[group][1]);
    end
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        wr_mismatch |= wr_port_en[0][slot][bank] != wr_port_en[1][slot][bank]
            || wr_port_word[0][slot][bank] != wr_port_word[1][slot][bank]
            || wr_port_source[0][slot][bank] != wr_port_source[1][slot][bank];
      end
    end
  end

  ond_secded_enc #(
    .DataWidth(CoefWidth),
    .CodeWidth(SlotWordWidth)
  ) u_scrub_encode (
    .data_i('0),
    .code_o(scrub_code)
  );

  logic                     scrub_busy_q;
  logic [BankAddrWidth-1:0] scrub_word_q;
  logic [     MaxSlots-1:0] scrub_slots_q;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        if (scrub_busy_q && scrub_slots_q[slot]) begin
          wr_en[slot][bank]   = 1'b1;
          wr_addr[slot][bank] = scrub_word_q;
          wr_code[slot][bank] = scrub_code;
        end else begin
          wr_en[slot][bank]   = wr_port_en[0][slot][bank] && !wr_mismatch && !wr_block_q;
          wr_addr[slot][bank] = wr_port_word[0][slot][bank];
          wr_code[slot][bank] = '0;
          for (int unsigned group = 0; group < NumWriteGroups; group++) begin
            for (int unsigned lane = 0; lane < NumLanes; lane++) begin
              if (wr_port_source[0][slot][bank][group*NumLanes+lane]) begin
                wr_code[slot][bank] |= wr_lane_code_q[group][lane];
              end
            end
          end
        end
      end
    end
  end

  // SCRUB
  // A pulse while busy adds its slots and restarts the sweep, which zeroes
  // every word of each slot named.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_busy_q  <= 1'b0;
      scrub_word_q  <= '0;
      scrub_slots_q <= '0;
    end else if (scrub_valid_i) begin
      scrub_busy_q  <= 1'b1;
      scrub_word_q  <= '0;
      scrub_slots_q <= (scrub_busy_q ? scrub_slots_q : '0) | scrub_slots_i;
    end else if (scrub_busy_q) begin
      scrub_word_q <= scrub_word_q + 1'b1;
      if (scrub_word_q == '1) begin
        scrub_busy_q  <= 1'b0;
        scrub_slots_q <= '0;
      end
    end
  end

  assign scrub_busy_o = scrub_busy_q;

  // COUNTER DETECTOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_counter_o <= 1'b0;
    end else begin
      err_counter_o <= rd_port_mismatch || (|rd_slot_mismatch) || (|rd_select_mismatch)
          || wr_mismatch;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic rd_conflict;
  logic wr_conflict;
  logic slot_out_of_range;

  // Sources sharing a read port must agree on the word, and a write port takes one.
  always_comb begin
    rd_conflict = 1'b0;
    wr_conflict = 1'b0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned bank = 0; bank < BanksPerSlot; bank++) begin
        for (int unsigned group = 0; group < NumReadGroups; group++) begin
          for (int unsigned lane = 0; lane < NumLanes; lane++) begin
            if (rd_map_q[group][0].lane_en[lane]
                && rd_map_q[group][0].slot == slot_id_t'(slot)
                && rd_map_q[group][0].bank[lane] == bank_t'(bank)
                && rd_map_q[group][0].word[lane] != rd_port_word[0][slot][bank]) begin
              rd_conflict = 1'b1;
            end
          end
        end
        if ($countones(wr_port_source[0][slot][bank]) > 1) begin
          wr_conflict = 1'b1;
        end
      end
    end
  end

  if (NumSlots < MaxSlots) begin : gen_slot_check
    always_comb begin
      slot_out_of_range = 1'b0;
      for (int unsigned group = 0; group < NumReadGroups; group++) begin
        if (rd_map_q[group][0].lane_en != '0
            && rd_map_q[group][0].slot >= slot_id_t'(NumSlots)) begin
          slot_out_of_range = 1'b1;
        end
      end
      for (int unsigned group = 0; group < NumWriteGroups; group++) begin
        if (wr_map_q[group][0].lane_en != '0
            && wr_map_q[group][0].slot >= slot_id_t'(NumSlots)) begin
          slot_out_of_range = 1'b1;
        end
      end
    end
  end else begin : gen_all_slots
    assign slot_out_of_range = 1'b0;
  end

  `OND_ASSERT(ReadBankConflict, !rd_conflict)
  `OND_ASSERT(WriteBankConflict, !wr_conflict)
  `OND_ASSERT(SlotInRange, !slot_out_of_range)
  `OND_ASSERT(ScrubWordsInOrder, scrub_busy_q && !scrub_valid_i |=> scrub_word_q == $past
                                 (scrub_word_q) + 1'b1 || !scrub_busy_q)
  `OND_ASSERT_KNOWN(ReadValidKnown, 1'b1, {rd_x_i.valid, rd_y_i.valid, rd_w_i.valid})
  `OND_ASSERT_KNOWN(WriteValidKnown, 1'b1, {wr0_i.valid, wr1_i.valid, block_writes_i})
  `OND_ASSERT_KNOWN(ScrubValidKnown, 1'b1, scrub_valid_i)
  `OND_ASSERT_KNOWN(WriteDataKnown, wr_en[0][0], wr_code[0][0])
`endif

endmodule
