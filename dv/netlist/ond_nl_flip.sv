// Flips one flip-flop of a check copy in the synthesized netlist and expects its detector
`include "flip_sites.svh"

module ond_nl_flip
  import ond_pkg::lane_ctrl_t;
  import ond_pkg::detector_e;
  import ond_pkg::DetCounter;
  import ond_pkg::DetDma;
  import ond_tb_pkg::*;
  import ond_tb_regs_pkg::*;
  import ond_tb_test_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned LaneValidBit = $bits(lane_ctrl_t) - 1;
  localparam int unsigned ComputeCycles = 40;  // lane-valid cycles before an address or pipeline flip
  localparam int unsigned StoreCycles = 4;  // store beats from the sequencer before a pack flip

  typedef enum int unsigned {
    WaitNone,
    WaitCompute,
    WaitLoadBurst,
    WaitStore
  } wait_e;

  ond_tb_env env;
  string kind;
  string site_name;
  detector_e expected;
  wait_e wait_for = WaitNone;
  bit armed = 0;
  int unsigned seen = 0;
  u64_t flip_cycle = 0;
  logic flip_before;
  logic flip_after;

  // FLIP
  // The cell models keep their state in a primitive, so the flip is a force
  // on the flip-flop's output from one falling edge to the next. The edge in
  // between loads the flipped value wherever the register holds itself.
  task automatic flip();
    @(negedge clk_i);
    case (kind)
      "agen": begin
        flip_before = `OND_NL_SITE_AGEN;
        force `OND_NL_SITE_AGEN = ~flip_before;
        #1 flip_after = `OND_NL_SITE_AGEN;
        @(negedge clk_i);
        release `OND_NL_SITE_AGEN;
      end
      "pipe": begin
        flip_before = `OND_NL_SITE_PIPE;
        force `OND_NL_SITE_PIPE = ~flip_before;
        #1 flip_after = `OND_NL_SITE_PIPE;
        @(negedge clk_i);
        release `OND_NL_SITE_PIPE;
      end
      "burst": begin
        flip_before = `OND_NL_SITE_BURST;
        force `OND_NL_SITE_BURST = ~flip_before;
        #1 flip_after = `OND_NL_SITE_BURST;
        @(negedge clk_i);
        release `OND_NL_SITE_BURST;
      end
      default: begin
        flip_before = `OND_NL_SITE_PACK;
        force `OND_NL_SITE_PACK = ~flip_before;
        #1 flip_after = `OND_NL_SITE_PACK;
        @(negedge clk_i);
        release `OND_NL_SITE_PACK;
      end
    endcase
  endtask

  // TRIGGER
  function automatic bit phase_seen();
    case (wait_for)
      WaitCompute: return tb_top.dut.u_bfly_array.ctrl_i[LaneValidBit] === 1'b1;
      WaitLoadBurst:
      return tb_top.m_axi_arvalid === 1'b1 && tb_top.m_axi_arready === 1'b1
          && tb_top.m_axi_araddr >= ond_tb_env::OperandBase
          && tb_top.m_axi_araddr < ond_tb_env::ResultBase;
      WaitStore: return tb_top.dut.u_seq.st_valid_o === 1'b1;
      default: return 0;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (armed && phase_seen()) begin
      seen++;
      if (wait_for == WaitLoadBurst || (wait_for == WaitCompute && seen == ComputeCycles)
          || (wait_for == WaitStore && seen == StoreCycles)) begin
        armed = 0;
        flip_cycle = env.cycle;
        fork
          flip();
        join_none
      end
    end
  end

  // JOB
  task automatic multiply(int unsigned tag, output ond_tb_record record, output bit hung,
                          output int unsigned wrong, output int unsigned mismatches);
    ond_tb_case vector = env.first_case(MinLogN);
    ond_tb_job job;
    ond_tb_expect expect_q;
    int unsigned written;
    job = env.multiply_job(tag, env.operand_addr(0), env.operand_addr(1), env.result_addr(0));
    env.place_job(job, 0, expect_q, 0);
    env.prefill(expect_q);
    env.lite_write(ring_reg_addr("OND_RING_PROD", 0), env.ring_prod[0] & 16'hFFFF);
    env.take_fault_record(record, hung);
    if (hung) return;
    env.store_bytes(expect_q.stores[0], wrong, written);
    mismatches = env.store_mismatches(expect_q.stores[0]);
    env.mem.revoke(env.placed_owner);
    env.follow_record(record);
  endtask

  // TEST
  initial begin
    ond_tb_case vector;
    ond_tb_record record;
    bit hung;
    int unsigned wrong;
    int unsigned mismatches;
    string what;

    if (!$value$plusargs("flip=%s", kind)) kind = "";
    case (kind)
      "agen": begin
        site_name = `OND_NL_NAME_AGEN;
        expected  = DetCounter;
        wait_for  = WaitCompute;
      end
      "pipe": begin
        site_name = `OND_NL_NAME_PIPE;
        expected  = DetCounter;
        wait_for  = WaitCompute;
      end
      "burst": begin
        site_name = `OND_NL_NAME_BURST;
        expected  = DetDma;
        wait_for  = WaitLoadBurst;
      end
      "pack": begin
        site_name = `OND_NL_NAME_PACK;
        expected  = DetDma;
        wait_for  = WaitStore;
      end
      default: ;
    endcase

    wait (tb_top.env != null);
    env = tb_top.env;
    if (wait_for == WaitNone) env.give_up($sformatf("unknown flip kind '%s'", kind));
    env.apply_reset();
    env.setup_engine(32'h1);
    vector = env.first_case(MinLogN);
    env.load_params(vector);
    env.mem.pack(env.operand_addr(0), 32, vector.a);
    env.mem.pack(env.operand_addr(1), 32, vector.b);

    // Reference job without a flip
    multiply(16'hD000, record, hung, wrong, mismatches);
    ond_tb_report::check(!hung, "reference multiply: completion record");
    if (!hung) begin
      ond_tb_report::check(record.error == ErrOk && mismatches == 0, $sformatf(
                           "reference multiply: record %s, %0d bytes wrong", record.describe(),
                           mismatches));
    end

    // Same job with one flip
    seen  = 0;
    armed = 1;
    multiply(16'hD001, record, hung, wrong, mismatches);
    what = $sformatf("flip of %s (%s)", site_name, kind);
    ond_tb_report::check(flip_cycle != 0, {what, ": applied"});
    ond_tb_report::check(flip_before !== 1'bx && flip_after === ~flip_before, $sformatf(
                         "%s: output %b before the flip, %b during it", what, flip_before,
                         flip_after));
    ond_tb_report::check(!hung, {what, ": completion record"});
    if (!hung) begin
      $display("RESULT: netlist flip %s: %s", kind, record.describe());
      ond_tb_report::check(record.error == ErrFault, $sformatf(
                           "%s: error %0h, expected FAULT", what, record.error));
      ond_tb_report::check(record.detector == expected, $sformatf(
                           "%s: detector %0d, expected %0d", what, record.detector, expected));
      ond_tb_report::check(wrong == 0, $sformatf("%s: %0d wrong bytes in memory", what, wrong));
    end
    env.finish_test();
  end

endmodule

bind tb_top ond_nl_flip u_netlist_flip (.clk_i(clk));
