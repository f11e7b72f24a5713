// Plan of one command: slot tag checks, passes, checker commands, hazards
module ond_seq_plan
  import ond_pkg::*;
  import ond_seq_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           enable_i,        // a command is being planned
    // command
    input  opcode_e        opcode_i,
    input  slot_id_t       dst_i,
    input  slot_id_t       src_a_i,
    input  slot_id_t       src_b_i,
    input  domain_e        domain_i,
    input  order_e         order_i,
    input  logic           set_i,           // the job's set
    input  log_n_t         log_n_i,
    // slot state
    input  logic     [7:0] tag_valid_i,
    input  logic     [7:0] tag_domain_i,    // 1 for NTT
    input  logic     [7:0] tag_set_i,
    input  logic     [7:0] known_i,         // shadow held by the checker
    input  logic           writer_valid_i,
    input  slot_id_t       writer_slot_i,
    input  opcode_e        writer_op_i,
    // plan
    output error_e         tag_error_o,
    output pass_t          main_pass_o,
    output pass_t          verify_pass_o,
    output logic           needs_verify_o,
    output chk_cmd_t [4:0] chk_list_o,
    output logic     [2:0] chk_count_o,
    output logic           writes_slot_o,
    output domain_e        dst_domain_o,
    output logic     [7:0] known_next_o,
    output logic           need_drain_o
);

  `include "ond_assert.svh"

  localparam int unsigned MaxChkCmds = 5;

  function automatic chk_cmd_t make_chk(chk_op_e op, tap_port_e port, logic [1:0] halves,
                                        slot_id_t dst, slot_id_t a, slot_id_t b);
    chk_cmd_t command;
    command.op     = op;
    command.port   = port;
    command.halves = halves;
    command.dst    = dst;
    command.a      = a;
    command.b      = b;
    return command;
  endfunction

  // SLOT TAGS
  logic    reads_a;
  logic    reads_b;
  logic    reads_dst;
  domain_e expect_a;
  domain_e expect_b;
  domain_e domain_a;
  error_e  tag_error;

  assign domain_a = tag_domain_i[src_a_i] ? DomainNtt : DomainCoef;

  always_comb begin
    logic slot_bad;
    logic domain_bad;

    reads_a   = 1'b0;
    reads_b   = 1'b0;
    reads_dst = 1'b0;
    expect_a  = DomainNtt;
    expect_b  = DomainNtt;
    unique case (opcode_i)
      OpStore: begin
        reads_a  = 1'b1;
        expect_a = domain_i;
      end
      OpNtt: begin
        reads_a  = 1'b1;
        expect_a = DomainCoef;
      end
      OpIntt:  reads_a = 1'b1;
      OpPmul: begin
        reads_a = 1'b1;
        reads_b = 1'b1;
      end
      OpPmac: begin
        reads_a   = 1'b1;
        reads_b   = 1'b1;
        reads_dst = 1'b1;
      end
      OpAdd, OpSub: begin
        reads_a  = 1'b1;
        reads_b  = 1'b1;
        expect_a = domain_a;
        expect_b = domain_a;
      end
      default: ;
    endcase

    slot_bad = (reads_a && (!tag_valid_i[src_a_i] || (tag_set_i[src_a_i] != set_i)))
        || (reads_b && (!tag_valid_i[src_b_i] || (tag_set_i[src_b_i] != set_i)))
        || (reads_dst && (!tag_valid_i[dst_i] || (tag_set_i[dst_i] != set_i)));
    domain_bad = (reads_a && (tag_domain_i[src_a_i] != expect_a))
        || (reads_b && (tag_domain_i[src_b_i] != expect_b))
        || (reads_dst && (tag_domain_i[dst_i] != DomainNtt));

    tag_error = ErrNone;
    if (slot_bad) begin
      tag_error = ErrSlot;
    end else if (domain_bad) begin
      tag_error = ErrDomain;
    end
  end

  // PASSES AND CHECKER COMMANDS
  pass_t                     main_pass;
  pass_t                     verify_pass;
  logic                      needs_verify;
  chk_cmd_t [MaxChkCmds-1:0] chk_list;
  logic     [           2:0] chk_count;
  logic                      writes_slot;
  domain_e                   dst_domain;
  logic     [           7:0] known_next;

  logic                      depends;
  logic                      chained;

  always_comb begin
    logic    known_a;
    logic    known_b;
    logic    known_dst;
    logic    verify_dst;
    logic    verify_a;
    chk_op_e stream_op;
    chk_op_e compare_op;

    known_a = known_i[src_a_i];
    known_b = known_i[src_b_i];
    known_dst = known_i[dst_i];
    stream_op = (domain_a == DomainNtt) ? ChkCapture : ChkEval;
    compare_op = (domain_a == DomainNtt) ? ChkCompareCapture : ChkCompareEval;

    main_pass = '0;
    main_pass.kind = PassPointwise;
    main_pass.mode = LaneMul;
    main_pass.dst = dst_i;
    main_pass.src_a = src_a_i;
    main_pass.src_b = src_b_i;
    main_pass.domain = domain_a;
    main_pass.log_n = log_n_i;
    main_pass.set = set_i;
    main_pass.tap_wr_en = 1'b1;

    chk_list = '0;
    chk_count = '0;
    known_next = known_i;
    writes_slot = 1'b1;
    dst_domain = DomainNtt;

    // A PMAC destination read in group W has no tap, so an unknown one is
    // captured by a read-only pass ahead of the PMAC. A COEF add or subtract
    // of two unknown sources would need three lane groups with its write
    // compare, so source a is evaluated by a read-only pass instead.
    verify_dst = (opcode_i == OpPmac) && !known_dst && (dst_i != src_a_i) && (dst_i != src_b_i);
    verify_a = (opcode_i inside {OpAdd, OpSub}) && (domain_a == DomainCoef) && !known_a
        && !known_b && (src_a_i != src_b_i);
    needs_verify = verify_dst || verify_a;

    unique case (opcode_i)
      OpLoad: begin
        main_pass.kind = PassLoad;
        main_pass.domain = domain_i;
        main_pass.reverse = (domain_i == DomainNtt) && (order_i == OrderNatural);
        chk_list[0] = make_chk((domain_i == DomainNtt) ? ChkCapture : ChkEval, TapPortWrite, 2'b01,
                               '0, dst_i, '0);
        chk_count = 3'd1;
        dst_domain = domain_i;
      end
      OpStore: begin
        // The converted stream on lane outputs 0 is compared with the
        // source's shadow, which an unknown source gets from the reads
        main_pass.kind      = PassStore;
        main_pass.domain    = domain_i;
        main_pass.reverse   = (domain_i == DomainNtt) && (order_i == OrderNatural);
        main_pass.tap_rd_en = !known_a;
        writes_slot         = 1'b0;
        if (!known_a) begin
          chk_list[chk_count] = make_chk((domain_i == DomainNtt) ? ChkCapture : ChkEval,
                                         TapPortRead, 2'b01, '0, src_a_i, '0);
          chk_count = chk_count + 3'd1;
        end
        chk_list[chk_count] = make_chk(
          (domain_i == DomainNtt) ? ChkStoreCapture : ChkStoreEval,
          TapPortWrite,
          2'b01,
          '0,
          src_a_i,
          '0
        );
        chk_count = chk_count + 3'd1;
        known_next[src_a_i] = 1'b1;
      end
      OpNtt: begin
        main_pass.kind      = PassNtt;
        main_pass.mode      = LaneCt;
        main_pass.domain    = DomainCoef;
        main_pass.tap_rd_en = !known_a;
        if (!known_a) begin
          chk_list[chk_count] = make_chk(ChkEval, TapPortRead, 2'b11, '0, src_a_i, '0);
          chk_count           = chk_count + 3'd1;
        end
        chk_list[chk_count] = make_chk(ChkCompareCapture, TapPortWrite, 2'b11, '0, src_a_i, '0);
        chk_count           = chk_count + 3'd1;
        chk_list[chk_count] = make_chk(ChkCopy, TapPortRead, 2'b00, dst_i, src_a_i, '0);
        chk_count           = chk_count + 3'd1;
        known_next[src_a_i] = 1'b1;
        dst_domain          = DomainNtt;
      end
      OpIntt: begin
        main_pass.kind      = PassIntt;
        main_pass.mode      = LaneGs;
        main_pass.domain    = DomainNtt;
        main_pass.tap_rd_en = !known_a;
        if (!known_a) begin
          chk_list[chk_count] = make_chk(ChkCapture, TapPortRead, 2'b11, '0, src_a_i, '0);
          chk_count           = chk_count + 3'd1;
        end
        chk_list[chk_count] = make_chk(ChkCompareEval, TapPortWrite, 2'b01, '0, src_a_i, '0);
        chk_count           = chk_count + 3'd1;
        chk_list[chk_count] = make_chk(ChkCopy, TapPortRead, 2'b00, dst_i, src_a_i, '0);
        chk_count           = chk_count + 3'd1;
        known_next[src_a_i] = 1'b1;
        dst_domain          = DomainCoef;
      end
      OpPmul, OpPmac, OpAdd, OpSub: begin
        unique case (opcode_i)
          OpPmac:  main_pass.mode = LaneMac;
          OpAdd:   main_pass.mode = LaneAdd;
          OpSub:   main_pass.mode = LaneSub;
          default: main_pass.mode = LaneMul;
        endcase
        main_pass.tap_rd_en = !known_a || !known_b;
        // The verify stream is always first in the list, and the control
        // sends the rest only after the verify pass has ended
        if (verify_dst) begin
          chk_list[chk_count] = make_chk(ChkCapture, TapPortRead, 2'b01, '0, dst_i, '0);
          chk_count           = chk_count + 3'd1;
        end
        if (!known_a) begin
          chk_list[chk_count] = make_chk(stream_op, TapPortRead, 2'b01, '0, src_a_i, '0);
          chk_count           = chk_count + 3'd1;
        end
        if (!known_b && (src_b_i != src_a_i)) begin
          chk_list[chk_count] = make_chk(stream_op, TapPortRead, 2'b10, '0, src_b_i, '0);
          chk_count           = chk_count + 3'd1;
        end
        unique case (opcode_i)
          OpPmac:
          chk_list[chk_count] = make_chk(ChkMac, TapPortRead, 2'b00, dst_i, src_a_i, src_b_i);
          OpAdd:
          chk_list[chk_count] = make_chk(ChkAdd, TapPortRead, 2'b00, dst_i, src_a_i, src_b_i);
          OpSub:
          chk_list[chk_count] = make_chk(ChkSub, TapPortRead, 2'b00, dst_i, src_a_i, src_b_i);
          default:
          chk_list[chk_count] = make_chk(ChkMul, TapPortRead, 2'b00, dst_i, src_a_i, src_b_i);
        endcase
        chk_count           = chk_count + 3'd1;
        chk_list[chk_count] = make_chk(compare_op, TapPortWrite, 2'b01, '0, dst_i, '0);
        chk_count           = chk_count + 3'd1;
        known_next[src_a_i] = 1'b1;
        known_next[src_b_i] = 1'b1;
        dst_domain          = domain_a;
      end
      default: writes_slot = 1'b0;
    endcase
    if (writes_slot) begin
      known_next[dst_i] = 1'b1;
    end

    verify_pass = main_pass;
    verify_pass.kind = PassStore;
    verify_pass.mode = LaneMul;
    verify_pass.src_a = verify_a ? src_a_i : dst_i;
    verify_pass.src_b = verify_a ? src_a_i : dst_i;
    verify_pass.domain = verify_a ? DomainCoef : DomainNtt;
    verify_pass.reverse = 1'b0;
    verify_pass.tap_rd_en = 1'b1;
    verify_pass.tap_wr_en = 1'b0;

    // Hazard against the last command that writes a slot
    depends = writer_valid_i && ((reads_a && (src_a_i == writer_slot_i))
        || (reads_b && (src_b_i == writer_slot_i))
        || (reads_dst && (dst_i == writer_slot_i)));
    chained = ((writer_op_i == OpNtt) && (opcode_i inside {OpPmul, OpPmac}))
        || ((writer_op_i inside {OpPmul, OpPmac}) && (opcode_i == OpIntt));
  end

  assign tag_error_o    = tag_error;
  assign main_pass_o    = main_pass;
  assign verify_pass_o  = verify_pass;
  assign needs_verify_o = needs_verify;
  assign chk_list_o     = chk_list;
  assign chk_count_o    = chk_count;
  assign writes_slot_o  = writes_slot;
  assign dst_domain_o   = dst_domain;
  assign known_next_o   = known_next;
  assign need_drain_o   = depends && !chained;

  // ASSERTIONS
  logic verify_first;

  assign verify_first = (chk_list[0].port == TapPortRead) && (chk_list[0].halves == 2'b01)
      && (chk_list[0].op inside {ChkEval, ChkCapture});

  `OND_ASSERT(PlanListBound, enable_i |-> (chk_count <= 3'(MaxChkCmds)))
  `OND_ASSERT(PlanVerifyOps,
              (enable_i && needs_verify) |-> (opcode_i inside {OpPmac, OpAdd, OpSub}))
  `OND_ASSERT(PlanVerifyFirst, (enable_i && needs_verify) |-> verify_first)
  `OND_ASSERT(PlanStoreWritesNothing, (enable_i && (opcode_i == OpStore)) |-> !writes_slot)
  `OND_ASSERT(
      PlanStoreCompared,
      (enable_i && (opcode_i == OpStore)) |-> (chk_list[chk_count-3'd1].op inside {ChkStoreEval, ChkStoreCapture}))
  `OND_ASSERT_KNOWN(PlanErrorKnown, enable_i, tag_error)
  `OND_ASSERT_KNOWN(PlanPassKnown, enable_i, main_pass)

endmodule
