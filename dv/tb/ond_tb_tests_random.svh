// RANDOM JOBS
// Each job is valid by construction from the slot tags the model holds, with
// at most one error placed on purpose, so the expected error is never a
// matter of which check runs first.
typedef enum int unsigned {
  FlawNone,
  FlawOpcode,
  FlawWidth,
  FlawCoefReversed,
  FlawNarrowStore,
  FlawSlotRange,
  FlawInvalidSource,
  FlawDomain,
  FlawOperand,
  FlawBusError,
  FlawCapacity,
  FlawOverlap
} flaw_e;

int unsigned random_buffer = 0;

function u64_t next_buffer(bit result);
  random_buffer = (random_buffer + 1) % 192;
  return (result ? result_addr(
      16 + random_buffer
  ) : operand_addr(
      16 + random_buffer
  )) + rng.below(
      16
  );
endfunction

function int unsigned pick_slot();
  return int'(rng.below(NumSlots));
endfunction

// A slot whose local tag matches, or -1
function int pick_tagged(const ref bit valid[NumSlots], const ref int unsigned domain[NumSlots],
                         input int want_domain);
  int candidates[$];
  for (int s = 0; s < NumSlots; s++) begin
    if (valid[s] && (want_domain < 0 || domain[s] == want_domain)) candidates.push_back(s);
  end
  if (candidates.size() == 0) return -1;
  return candidates[rng.below(candidates.size())];
endfunction

function ond_tb_job random_job(int unsigned tag, int unsigned set, flaw_e flaw,
                               output int unsigned flaw_error);
  ond_tb_job job = new(tag, set);
  ond_tb_param_set params = model.sets[set];
  int unsigned n = 1 << params.log_n;
  int unsigned p_bits = bit_length(params.p);
  int unsigned count = (flaw == FlawCapacity) ? MaxCommands : 1 + rng.below(MaxCommands);
  int unsigned flaw_at = rng.below(count);
  int unsigned beats = 0;
  ond_tb_store staged[$];
  bit valid[NumSlots];
  int unsigned domain[NumSlots];
  flaw_error = ErrOk;
  for (int s = 0; s < NumSlots; s++) begin
    valid[s]  = model.slots[s].valid && model.slots[s].set == set;
    domain[s] = model.slots[s].domain;
  end

  for (int c = 0; c < count; c++) begin
    ond_tb_command cmd;
    int a = pick_tagged(valid, domain, -1);
    int coef = pick_tagged(valid, domain, DomainCoef);
    int ntt = pick_tagged(valid, domain, DomainNtt);
    int unsigned choice = rng.below(8);
    int unsigned dst = pick_slot();
    bit flawed = (c == flaw_at) && flaw != FlawNone;
    int unsigned store_width = p_bits + rng.below(33 - p_bits);
    u64_t store_addr = next_buffer(1);

    // Staging near its capacity: STOREs fill it, narrowed to fit unless the
    // flaw is to overflow it
    if (flaw == FlawCapacity && c != 0) choice = 1;
    if (flaw == FlawOverlap && staged.size() != 0 && rng.chance(50)) choice = 0;
    if (choice == 1) begin
      if (flaw == FlawCapacity) begin
        store_width = 32;
      end else if (beats + store_beats(store_addr, store_width, n) > StagingBeats) begin
        store_width = p_bits;
        if (beats + store_beats(store_addr, store_width, n) > StagingBeats) choice = 0;
      end
    end

    // Commands that need a source fall back to LOAD when none fits
    if (choice == 1 && a < 0) choice = 0;
    if (choice == 2 && coef < 0) choice = 0;
    if (choice == 3 && ntt < 0) choice = 0;
    if (choice >= 4 && choice <= 5 && ntt < 0) choice = 0;
    if (choice >= 6 && a < 0) choice = 0;
    if (choice == 5 && !(valid[dst] && domain[dst] == DomainNtt)) choice = 4;

    case (choice)
      1: begin
        int unsigned width = store_width;
        u64_t addr = store_addr;
        int unsigned order = (domain[a] == DomainNtt) ? rng.below(2) : 0;
        ond_tb_store span = new();
        cmd = job.store(a, addr, width, domain[a], order);
        beats += store_beats(addr, width, n);
        span.addr   = addr;
        span.length = n * width / 8;
        staged.push_back(span);
        if (flaw == FlawCapacity && beats > StagingBeats) begin
          flaw_error = ErrDescriptor;
        end else if (flawed && flaw == FlawNarrowStore && p_bits > 12) begin
          cmd.width  = 12 + rng.below(p_bits - 12);
          flaw_error = ErrDescriptor;
        end else if (flawed && flaw == FlawBusError) begin
          mem.add_error(addr + rng.below(n * width / 8), 1, rng.chance(50
                        ) ? RespSlverr : RespDecerr);
          flaw_error = ErrSlverr;
        end
      end
      2: begin
        cmd = job.add(OpNtt, dst, coef);
        valid[dst] = 1;
        domain[dst] = DomainNtt;
      end
      3: begin
        cmd = job.add(OpIntt, dst, ntt);
        valid[dst] = 1;
        domain[dst] = DomainCoef;
      end
      4: begin
        cmd = job.add(OpPmul, dst, ntt, pick_tagged(valid, domain, DomainNtt));
        valid[dst] = 1;
        domain[dst] = DomainNtt;
      end
      5: begin
        cmd = job.add(OpPmac, dst, ntt, pick_tagged(valid, domain, DomainNtt));
      end
      6, 7: begin
        int b = pick_tagged(valid, domain, domain[a]);
        cmd = job.add((choice == 6) ? OpAdd : OpSub, dst, a, b);
        valid[dst] = 1;
        domain[dst] = domain[a];
      end
      default: begin
        int unsigned width = 12 + rng.below(21);
        u64_t bound = (width < p_bits) ? (u64_t'(1) << width) : params.p;
        u64_t addr = next_buffer(0);
        u64_t length = u64_t'(n) * width / 8;
        int unsigned load_domain = rng.below(2);
        int unsigned order = (load_domain == DomainNtt) ? rng.below(2) : 0;
        coef_array_t values = random_values(n, bound);

        // Beside or over the range of an earlier STORE of this job
        if (staged.size() != 0 && (flaw == FlawOverlap || rng.chance(30))) begin
          ond_tb_store target = staged[rng.below(staged.size())];
          u64_t limit = (length < target.length) ? length : target.length;
          u64_t shared = (flaw == FlawOverlap) ? (rng.chance(50) ? 1 : 1 + rng.below(limit)) : 0;
          u64_t candidate = rng.chance(
              50
          ) ? target.addr + target.length - shared : target.addr + shared - length;
          bit clash = 0;
          foreach (staged[i]) if (staged[i].overlaps(candidate, length)) clash = 1;
          if (flaw == FlawOverlap || !clash) begin
            addr = candidate;
            if (flaw == FlawOverlap) flaw_error = ErrDescriptor;
          end
        end
        if (flaw_error != ErrOk) begin
          // The overlap is the flaw of this job
        end else if (flawed && flaw == FlawOperand && width >= p_bits) begin
          values[rng.below(n)] = params.p + rng.below((u64_t'(1) << width) - params.p);
          flaw_error = ErrOperand;
        end else if (flawed && flaw == FlawBusError) begin
          mem.add_error(addr + rng.below(n * width / 8), 1, rng.chance(50
                        ) ? RespSlverr : RespDecerr);
          flaw_error = ErrSlverr;
        end
        mem.pack(addr, width, values);
        model.forget(addr, length);
        cmd = job.load(dst, addr, width, load_domain, order);
        valid[dst] = 1;
        domain[dst] = load_domain;
      end
    endcase

    // Flaws that fit any command
    if (flawed && flaw_error == ErrOk) begin
      case (flaw)
        FlawOpcode: begin
          cmd.opcode = rng.chance(50) ? 0 : 10 + rng.below(6);
          flaw_error = ErrDescriptor;
        end
        FlawWidth: begin
          if (cmd.opcode inside {OpLoad, OpStore}) begin
            cmd.width  = rng.chance(50) ? rng.below(12) : 33 + rng.below(31);
            flaw_error = ErrDescriptor;
          end
        end
        FlawCoefReversed: begin
          if (cmd.opcode inside {OpLoad, OpStore} && cmd.domain == DomainCoef) begin
            cmd.order  = 1;
            flaw_error = ErrDescriptor;
          end
        end
        FlawSlotRange: begin
          if (NumSlots < 8 && cmd.writes_dst()) begin
            cmd.dst = NumSlots + rng.below(8 - NumSlots);
            flaw_error = ErrSlot;
          end
        end
        FlawInvalidSource: begin
          int invalid[$];
          for (int s = 0; s < NumSlots; s++) if (!valid[s]) invalid.push_back(s);
          if (cmd.reads_a() && invalid.size() != 0) begin
            cmd.src_a  = invalid[rng.below(invalid.size())];
            flaw_error = ErrSlot;
          end
        end
        FlawDomain: begin
          if (cmd.opcode == OpNtt && ntt >= 0) begin
            cmd.src_a  = ntt;
            flaw_error = ErrDomain;
          end else if (cmd.opcode == OpIntt && coef >= 0) begin
            cmd.src_a  = coef;
            flaw_error = ErrDomain;
          end
        end
        default: ;
      endcase
    end
    if (flaw_error != ErrOk) break;
  end
  return job;
endfunction

task test_random_jobs();
  ond_tb_case  small_case = first_case(MinLogN);
  ond_tb_case  large_case = first_case(MinLogN + 1);
  int unsigned jobs = 60;
  int unsigned tag = 16'h8000;
  int unsigned errors_seen = 0;
  int unsigned failures;
  void'($value$plusargs("jobs=%d", jobs));
  setup_engine();
  load_params(small_case, 0);
  load_params(large_case, 1);

  for (int unsigned j = 0; j < jobs; j++) begin
    int unsigned set = rng.below(NumSets);
    flaw_e flaw = rng.chance(25) ? flaw_e'(1 + rng.below(FlawOverlap)) : FlawNone;
    int unsigned flaw_error;
    ond_tb_job job = random_job(tag++, set, flaw, flaw_error);
    ond_tb_expect expect_q;
    string what = $sformatf(
        "random job %0d (set %0d, %0d commands, flaw %s)", j, set, job.commands.size(), flaw.name()
    );
    current_job = what;
    submit(job);
    expect_q = pending[pending.size()-1];
    if (flaw_error == ErrSlverr) begin
      ond_tb_report::check(expect_q.record.error inside {ErrSlverr, ErrDecerr}, {
                           what, ": model sees the bus error"});
    end else begin
      ond_tb_report::check(
          expect_q.record.error == flaw_error, $sformatf(
          "%s: model gives %0h, generator placed %0h", what, expect_q.record.error, flaw_error));
    end
    collect_timed_out = 0;
    failures = ond_tb_report::failed;
    collect(1, 200_000, 1);
    mem.clear_errors();
    if (collect_timed_out) begin
      $display("CASE: %s: expected error %0h, no record (hang)", what, expect_q.record.error);
      ond_tb_report::check(0, {what, ": no completion record"});
      recover_engine();
    end else if (last_record.error != expect_q.record.error) begin
      $display("CASE: %s: expected error %0h, seen %0h (detector %0d, command %0d)", what,
               expect_q.record.error, last_record.error, last_record.detector, last_record.command);
      foreach (job.commands[c]) $display("  command %0d: %s", c, job.commands[c].describe());
      follow_scrub();
    end else if (ond_tb_report::failed != failures) begin
      $display("CASE: %s: record error %0h as expected, but the scoreboard disagrees", what,
               last_record.error);
      foreach (job.commands[c]) $display("  command %0d: %s", c, job.commands[c].describe());
    end
    if (last_record.error != ErrOk) errors_seen++;
  end
  $display("RESULT: random_jobs: %0d jobs, %0d ended in an error record", jobs, errors_seen);
endtask
