// Held job words with parity, set constants and the descriptor decision
module ond_seq_job
  import ond_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       accept_i,
    // The ring, index, attempt and tag stay with the ring manager
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                       job_i,
    input  job_parity_t                job_parity_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       load_stage_i,     // cycle after the accept
    input  logic                       check_stage_i,    // cycle of the decision
    input  logic                       parity_en_i,
    input  param_const_t [NumSets-1:0] tw_const_i,
    input  logic         [NumSets-1:0] tw_set_valid_i,
    // job header and constants
    output logic         [        2:0] count_o,
    output logic                       set_o,
    output param_const_t               const_o,          // held from the cycle after the accept
    output logic                       start_checker_o,
    // descriptor decision
    output error_e                     check_error_o,
    output logic         [        2:0] check_index_o,
    output logic                       param_only_o,
    output logic                       param_job_o,
    output logic         [        7:0] dst_mask_o,
    output logic                       err_parity_o,
    // selected command
    input  logic         [        2:0] select_i,
    input  logic                       select_step_i,    // select_i steps by one
    output opcode_e                    opcode_o,
    output slot_id_t                   dst_o,
    output slot_id_t                   src_a_o,
    output slot_id_t                   src_b_o,
    output logic         [        5:0] width_o,
    output domain_e                    domain_o,
    output order_e                     order_o,
    output logic                       cmd_set_o,
    output addr_t                      addr_o,
    // command under the range scan
    output logic                       transfers_o,      // a LOAD or STORE in the job
    input  logic         [        2:0] scan_select_i,
    output opcode_e                    scan_opcode_o,
    output addr_t                      scan_addr_o,
    output logic         [        5:0] scan_width_o
);

  `include "ond_assert.svh"

  // Command fields kept for the job, covered by one parity bit each
  typedef struct packed {
    addr_t      addr;
    logic       set;
    order_e     order;
    domain_e    domain;
    logic [5:0] width;
    slot_id_t   src_b;
    slot_id_t   src_a;
    slot_id_t   dst;
    opcode_e    opcode;
  } held_cmd_t;

  // CAPTURE
  // The held parity is formed from the parity of the fetched words and the
  // bits left behind, never from the held bits themselves, so a flip of the
  // hand-over register in the cycle of the accept is still found
  localparam int unsigned CmdWords = 4;
  localparam int unsigned HeaderWords = 4;

  held_cmd_t [MaxCommands-1:0] cmd_in;
  logic      [MaxCommands-1:0] cmd_parity_in;
  logic                        header_parity_in;
  held_cmd_t [MaxCommands-1:0] cmd_q;
  logic      [MaxCommands-1:0] cmd_parity_q;
  logic      [            2:0] count_q;
  logic                        set_q;
  logic      [            7:0] slot_mask_q;
  logic      [    NumSets-1:0] set_mask_q;
  logic                        header_parity_q;
  logic                        reserved_bad;
  logic                        reserved_bad_q;  // reserved words failed at the accept

  always_comb begin
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      cmd_in[index].addr   = job_i.descriptor.commands[index].addr;
      cmd_in[index].set    = job_i.descriptor.commands[index].set;
      cmd_in[index].order  = job_i.descriptor.commands[index].order;
      cmd_in[index].domain = job_i.descriptor.commands[index].domain;
      cmd_in[index].width  = job_i.descriptor.commands[index].width;
      cmd_in[index].src_b  = job_i.descriptor.commands[index].src_b;
      cmd_in[index].src_a  = job_i.descriptor.commands[index].src_a;
      cmd_in[index].dst    = job_i.descriptor.commands[index].dst;
      cmd_in[index].opcode = job_i.descriptor.commands[index].opcode;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      cmd_parity_in[index] = job_parity_i.words[HeaderWords+CmdWords*index]
          ^ job_parity_i.words[HeaderWords+CmdWords*index+2]
          ^ job_parity_i.words[HeaderWords+CmdWords*index+3]
          ^ (^{job_i.descriptor.commands[index].reserved_c,
               job_i.descriptor.commands[index].reserved_b,
               job_i.descriptor.commands[index].reserved_a,
               job_i.descriptor.commands[index].reserved_9,
               job_i.descriptor.commands[index].reserved_8,
               job_i.descriptor.commands[index].reserved_7});
    end
    header_parity_in = job_parity_i.words[0] ^ job_parity_i.masks
        ^ (^{job_i.descriptor.header.reserved_b, job_i.descriptor.header.reserved_a,
             job_i.descriptor.header.tag});
  end

  // RESERVED WORDS
  // The reserved words are not held, so their parity is checked once, on
  // the hand-over register in the cycle of the accept
  always_comb begin
    reserved_bad = 1'b0;
    for (int unsigned word = 0; word < HeaderWords - 1; word++) begin
      reserved_bad |= (^job_i.descriptor.header.reserved_w1[32*word+:32])
          != job_parity_i.words[word+1];
    end
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      reserved_bad |= (^job_i.descriptor.commands[index].reserved_w1)
          != job_parity_i.words[HeaderWords+CmdWords*index+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_bad_q <= 1'b0;
    end else if (accept_i) begin
      reserved_bad_q <= reserved_bad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q           <= '0;
      cmd_parity_q    <= '0;
      count_q         <= '0;
      set_q           <= 1'b0;
      slot_mask_q     <= '0;
      set_mask_q      <= '0;
      header_parity_q <= 1'b0;
    end else if (accept_i) begin
      cmd_q <= cmd_in;
      cmd_parity_q <= cmd_parity_in;
      count_q <= job_i.descriptor.header.count;
      set_q <= job_i.descriptor.header.set;
      slot_mask_q <= job_i.slot_mask;
      set_mask_q <= job_i.set_mask;
      header_parity_q <= header_parity_in;
    end
  end

  // SELECTED COMMAND
  // The 3-bit selects can name an eighth command, which reads as zero. The
  // command under preparation is registered as the select steps, from the
  // entry after the current one, so the select's fan-out into the held words
  // stays off the paths that use the command. It keeps its own parity.
  localparam int unsigned CmdSelects = 8;

  held_cmd_t [CmdSelects-1:0] cmd_read;
  logic      [CmdSelects-1:0] cmd_parity_read;
  held_cmd_t                  cmd_selected;
  logic                       selected_parity_q;

  assign cmd_read[MaxCommands-1:0] = cmd_q;
  assign cmd_read[CmdSelects-1:MaxCommands] = '0;
  assign cmd_parity_read = CmdSelects'(cmd_parity_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_selected      <= '0;
      selected_parity_q <= 1'b0;
    end else if (accept_i) begin
      cmd_selected      <= cmd_in[0];
      selected_parity_q <= cmd_parity_in[0];
    end else if (select_step_i) begin
      cmd_selected      <= cmd_read[select_i+3'd1];
      selected_parity_q <= cmd_parity_read[select_i+3'd1];
    end
  end

  assign count_o       = count_q;
  assign set_o         = set_q;
  assign opcode_o      = cmd_selected.opcode;
  assign dst_o         = cmd_selected.dst;
  assign src_a_o       = cmd_selected.src_a;
  assign src_b_o       = cmd_selected.src_b;
  assign width_o       = cmd_selected.width;
  assign domain_o      = cmd_selected.domain;
  assign order_o       = cmd_selected.order;
  assign cmd_set_o     = cmd_selected.set;
  assign addr_o        = cmd_selected.addr;

  assign scan_opcode_o = cmd_read[scan_select_i].opcode;
  assign scan_addr_o   = cmd_read[scan_select_i].addr;
  assign scan_width_o  = cmd_read[scan_select_i].width;

  always_comb begin
    transfers_o = 1'b0;
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      if ((32'(index) < 32'(count_q)) && (cmd_q[index].opcode inside {OpLoad, OpStore})) begin
        transfers_o = 1'b1;
      end
    end
  end

  // PARITY
  // Every held word is checked in every cycle of the job
  logic parity_bad;
  logic err_parity_q;

  always_comb begin
    parity_bad = ((^{count_q, set_q, slot_mask_q, set_mask_q}) != header_parity_q)
        || ((^cmd_selected) != selected_parity_q) || reserved_bad_q;
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      parity_bad |= (^cmd_q[index]) != cmd_parity_q[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_parity_q <= 1'b0;
    end else begin
      err_parity_q <= parity_en_i && parity_bad;
    end
  end

  assign err_parity_o = err_parity_q;

  // CHECKER START
  // ChkStart can leave with the accept when the job names a valid set of
  // its own and holds no PARAM, which covers every job that passes the
  // descriptor checks below and is not a PARAM job
  always_comb begin
    start_checker_o = (job_i.descriptor.header.count != '0)
        && tw_set_valid_i[job_i.descriptor.header.set]
        && job_i.set_mask[job_i.descriptor.header.set];
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      if ((32'(index) < 32'(job_i.descriptor.header.count))
          && (job_i.descriptor.commands[index].opcode == OpParam)) begin
        start_checker_o = 1'b0;
      end
    end
  end

  // SET CONSTANTS
  param_const_t set_const;
  param_const_t const_q;
  logic [5:0] p_bits;

  assign set_const = tw_const_i[set_q];

  always_comb begin
    p_bits = '0;
    for (int unsigned bit_index = 0; bit_index < CoefWidth; bit_index++) begin
      if (set_const.p[bit_index]) begin
        p_bits = 6'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_q <= '0;
    end else if (load_stage_i) begin
      const_q <= set_const;
    end
  end

  assign const_o = const_q;

  // DESCRIPTOR CHECKS
  error_e [MaxCommands-1:0]      cmd_error;
  logic   [MaxCommands-1:0]      cmd_is_param;
  logic   [MaxCommands-1:0]      cmd_enable;
  logic   [MaxCommands-1:0][7:0] cmd_dst_mask;

  for (genvar index = 0; index < MaxCommands; index++) begin : gen_validate
    assign cmd_enable[index] = (32'(index) < 32'(count_q));

    ond_seq_validate u_validate (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (cmd_enable[index]),
        .opcode_i   (cmd_q[index].opcode),
        .dst_i      (cmd_q[index].dst),
        .src_a_i    (cmd_q[index].src_a),
        .src_b_i    (cmd_q[index].src_b),
        .width_i    (cmd_q[index].width),
        .domain_i   (cmd_q[index].domain),
        .order_i    (cmd_q[index].order),
        .set_i      (cmd_q[index].set),
        .slot_mask_i(slot_mask_q),
        .set_mask_i (set_mask_q),
        .p_bits_i   (p_bits),
        .error_o    (cmd_error[index]),
        .is_param_o (cmd_is_param[index]),
        .dst_mask_o (cmd_dst_mask[index])
    );
  end

  // Header errors come first, then the first failing command, then the set
  logic [7:0] job_dst_mask;

  always_comb begin
    logic       has_param;
    logic       has_other;
    logic [2:0] mix_index;
    logic       mix_found;

    has_param    = 1'b0;
    has_other    = 1'b0;
    mix_index    = '0;
    mix_found    = 1'b0;
    job_dst_mask = '0;
    for (int unsigned index = 0; index < MaxCommands; index++) begin
      if (cmd_enable[index]) begin
        if (!mix_found && ((cmd_is_param[index] && has_other)
            || (!cmd_is_param[index] && has_param))) begin
          mix_found = 1'b1;
          mix_index = 3'(index);
        end
        has_param |= cmd_is_param[index];
        has_other |= !cmd_is_param[index];
      end
      job_dst_mask |= cmd_dst_mask[index];
    end
    param_only_o  = has_param && !has_other;

    check_error_o = ErrNone;
    check_index_o = '0;
    for (int index = MaxCommands - 1; index >= 0; index--) begin
      if (cmd_error[index] != ErrNone) begin
        check_error_o = cmd_error[index];
        check_index_o = 3'(index);
      end
    end

    if (count_q == '0) begin
      check_error_o = ErrDescriptor;
      check_index_o = '0;
    end else if (mix_found) begin
      check_error_o = ErrDescriptor;
      check_index_o = mix_index;
    end else if (!param_only_o && !set_mask_q[set_q]) begin
      check_error_o = ErrPermission;
      check_index_o = '0;
    end else if (!param_only_o && !tw_set_valid_i[set_q]) begin
      check_error_o = ErrSetInvalid;
      check_index_o = '0;
    end
  end

  // Only slots of the build that the ring may use are ever scrubbed. The
  // mask is needed in the decision cycle itself when the job fails there.
  localparam logic [7:0] BuildSlots = 8'((1 << NumSlots) - 1);

  logic       param_job_q;
  logic [7:0] dst_mask;
  logic [7:0] dst_mask_q;

  assign dst_mask = job_dst_mask & slot_mask_q & BuildSlots;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_job_q <= 1'b0;
      dst_mask_q  <= '0;
    end else if (check_stage_i) begin
      param_job_q <= param_only_o;
      dst_mask_q  <= dst_mask;
    end
  end

  assign param_job_o = param_job_q;
  assign dst_mask_o  = check_stage_i ? dst_mask : dst_mask_q;

  // ASSERTIONS
  `OND_ASSERT(JobSelectInRange, select_i < 3'(MaxCommands))
  `OND_ASSERT(JobSelectedFollows, !accept_i |=> (cmd_selected == cmd_read[select_i]))
  `OND_ASSERT(JobParamNamesNoSlot, (check_stage_i && param_only_o) |-> (job_dst_mask == '0))
  `OND_ASSERT_KNOWN(JobDecisionKnown, check_stage_i, check_error_o)
  `OND_ASSERT_KNOWN(JobParityKnown, 1'b1, err_parity_o)

endmodule
