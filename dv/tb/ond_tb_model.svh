// REFERENCE MODEL
// Works command by command on slots in plain modular arithmetic. Slot position
// k of an NTT-domain slot holds a(psi^(2 brv(k) + 1)); a COEF slot holds the
// coefficients in natural order.
class ond_tb_store;
  u64_t addr;
  int unsigned width;
  int unsigned length;  // bytes
  int unsigned command;
  u64_t p;
  u64_t values[];  // in memory order
  byte unsigned image[];
  byte unsigned previous[];  // memory at the start of the job

  // Outcome in memory: bytes below written hold the image, bytes from there
  // to unchanged_end hold what was there before, and the rest may hold either
  // where loose is set (beats sent before a write error came back).
  int unsigned written;
  int unsigned unchanged_end;
  bit loose;

  function bit overlaps(u64_t first, u64_t length);
    return first < addr + u64_t'(this.length) && addr < first + length;
  endfunction
endclass

typedef class ond_tb_slot;

class ond_tb_expect;
  ond_tb_record record;
  bit check_command;  // COMMAND is defined for this error
  bit check_slots;  // slots-scrubbed field is defined for this outcome
  bit check_tag = 1;
  bit check_partial = 1;
  ond_tb_store stores[$];
  string trace;

  // For a retry: the job and the slots and sets it started from
  ond_tb_job job;
  int unsigned ring_mask;
  ond_tb_slot start_slots[NumSlots];
  bit start_sets_valid[NumSets];

  function new();
    record = new();
  endfunction
endclass

class ond_tb_param_set;
  bit valid;
  u64_t p;
  u64_t psi;
  int unsigned log_n;
  u64_t p_inv_neg;
endclass

class ond_tb_slot;
  bit valid;
  int unsigned domain;
  int unsigned set;
  u64_t data[];

  function ond_tb_slot copy();
    copy = new();
    copy.valid = valid;
    copy.domain = domain;
    copy.set = set;
    copy.data = data;
  endfunction
endclass

class ond_tb_model;
  ond_tb_param_set sets[NumSets];
  ond_tb_slot slots[NumSlots];
  ond_tb_mem mem;
  byte unsigned image[u64_t];  // bytes the model has stored, ahead of the DUT

  function new(ond_tb_mem mem);
    this.mem = mem;
    foreach (sets[i]) sets[i] = new();
    foreach (slots[i]) slots[i] = new();
  endfunction

  function void reset();
    foreach (sets[i]) sets[i].valid = 0;
    foreach (slots[i]) slots[i].valid = 0;
  endfunction

  // Memory as the model expects it: its own stores first
  function byte unsigned read8(u64_t addr);
    return image.exists(addr) ? image[addr] : mem.read8(addr);
  endfunction

  function void read_coefs(u64_t addr, int unsigned width, int unsigned count, ref u64_t values[]);
    u64_t accumulator = 0;
    int unsigned held = 0;
    u64_t mask = (u64_t'(1) << width) - 1;
    values = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      while (held < width) begin
        accumulator |= u64_t'(read8(addr)) << held;
        addr++;
        held += 8;
      end
      values[i] = accumulator & mask;
      accumulator >>= width;
      held -= width;
    end
  endfunction

  // TRANSFORMS
  // Merged Cooley-Tukey, natural order in, bit-reversed order out
  function void forward(ref u64_t data[], input u64_t p, input u64_t psi, input int unsigned log_n);
    int unsigned n = 1 << log_n;
    int unsigned span = n;
    u64_t powers[] = new[n];
    powers[0] = 1;
    for (int unsigned i = 1; i < n; i++) powers[i] = mod_mul(powers[i-1], psi, p);
    for (int unsigned m = 1; m < n; m = m * 2) begin
      span = span / 2;
      for (int unsigned i = 0; i < m; i++) begin
        u64_t twiddle = powers[bit_reverse(m+i, log_n)];
        int unsigned first = 2 * i * span;
        for (int unsigned j = first; j < first + span; j++) begin
          u64_t u = data[j];
          u64_t v = mod_mul(data[j+span], twiddle, p);
          data[j] = mod_add(u, v, p);
          data[j+span] = mod_sub(u, v, p);
        end
      end
    end
  endfunction

  // Gentleman-Sande, bit-reversed order in, natural order out, scaled by 1/n
  function void inverse(ref u64_t data[], input u64_t p, input u64_t psi, input int unsigned log_n);
    int unsigned n = 1 << log_n;
    int unsigned span = 1;
    u64_t psi_inv = mod_inv(psi, p);
    u64_t n_inv = mod_inv(u64_t'(n), p);
    u64_t powers[] = new[n];
    powers[0] = 1;
    for (int unsigned i = 1; i < n; i++) powers[i] = mod_mul(powers[i-1], psi_inv, p);
    for (int unsigned m = n; m > 1; m = m / 2) begin
      int unsigned half = m / 2;
      int unsigned first = 0;
      for (int unsigned i = 0; i < half; i++) begin
        u64_t twiddle = powers[bit_reverse(half+i, log_n)];
        for (int unsigned j = first; j < first + span; j++) begin
          u64_t u = data[j];
          u64_t v = data[j+span];
          data[j] = mod_add(u, v, p);
          data[j+span] = mod_mul(mod_sub(u, v, p), twiddle, p);
        end
        first += 2 * span;
      end
      span = span * 2;
    end
    foreach (data[j]) data[j] = mod_mul(data[j], n_inv, p);
  endfunction

  // CHECKS
  function bit slot_in_build(int unsigned slot);
    return slot < NumSlots;
  endfunction

  // Slots a job names as destinations, as a bit mask
  function int unsigned destination_mask(ond_tb_job job);
    int unsigned mask = 0;
    for (int c = 0; c < job.count && c < job.commands.size(); c++) begin
      if (job.commands[c].writes_dst() && slot_in_build(job.commands[c].dst)) begin
        mask |= 1 << job.commands[c].dst;
      end
    end
    return mask;
  endfunction

  // Descriptor, slot range and permission checks that need no slot state.
  // Returns the error and sets the failing command.
  function int unsigned check_static(ond_tb_job job, int unsigned ring_mask, ref int command,
                                     ref bit command_defined);
    bit has_param = 0;
    bit has_other = 0;
    command_defined = 1;
    command = 0;
    if (job.count == 0 || job.count > job.commands.size()) begin
      command_defined = 0;
      return ErrDescriptor;
    end
    for (int c = 0; c < job.count; c++) begin
      if (job.commands[c].opcode == OpParam) has_param = 1;
      else has_other = 1;
    end
    if (has_param && has_other) begin
      command_defined = 0;
      return ErrDescriptor;
    end
    for (int c = 0; c < job.count; c++) begin
      ond_tb_command cmd = job.commands[c];
      command = c;
      if (!(cmd.opcode inside {[OpLoad : OpParam]})) return ErrDescriptor;
      if (cmd.opcode inside {OpLoad, OpStore}) begin
        if (cmd.width < 12 || cmd.width > 32) return ErrDescriptor;
        if (cmd.domain == DomainCoef && cmd.order == 1) return ErrDescriptor;
      end
    end
    for (int c = 0; c < job.count; c++) begin
      ond_tb_command cmd = job.commands[c];
      command = c;
      if (cmd.writes_dst() && !slot_in_build(cmd.dst)) return ErrSlot;
      if (cmd.reads_a() && !slot_in_build(cmd.src_a)) return ErrSlot;
      if (cmd.reads_b() && !slot_in_build(cmd.src_b)) return ErrSlot;
    end
    for (int c = 0; c < job.count; c++) begin
      ond_tb_command cmd = job.commands[c];
      int unsigned   set = (cmd.opcode == OpParam) ? cmd.set : job.set;
      command = c;
      if (!ring_mask[8+set]) return ErrPermission;
      if (cmd.writes_dst() && !ring_mask[cmd.dst]) return ErrPermission;
      if (cmd.reads_a() && !ring_mask[cmd.src_a]) return ErrPermission;
      if (cmd.reads_b() && !ring_mask[cmd.src_b]) return ErrPermission;
    end
    if (!has_param) begin
      if (!sets[job.set].valid) begin
        command_defined = 0;
        return ErrSetInvalid;
      end
      for (int c = 0; c < job.count; c++) begin
        ond_tb_command cmd = job.commands[c];
        command = c;
        if (cmd.opcode == OpStore && cmd.width < bit_length(sets[job.set].p)) begin
          return ErrDescriptor;
        end
      end
      return check_staging(job, command);
    end
    return ErrOk;
  endfunction

  // Staging capacity and LOAD over an earlier STORE, in command order
  function int unsigned check_staging(ond_tb_job job, ref int command);
    int unsigned n = 1 << sets[job.set].log_n;
    int unsigned beats = 0;
    ond_tb_store ranges[$];
    for (int c = 0; c < job.count; c++) begin
      ond_tb_command cmd = job.commands[c];
      u64_t length = u64_t'(n) * cmd.width / 8;
      command = c;
      if (cmd.opcode == OpStore) begin
        ond_tb_store staged = new();
        beats += store_beats(cmd.addr, cmd.width, n);
        if (beats > StagingBeats) return ErrDescriptor;
        staged.addr   = cmd.addr;
        staged.length = int'(length);
        ranges.push_back(staged);
      end else if (cmd.opcode == OpLoad) begin
        foreach (ranges[i]) if (ranges[i].overlaps(cmd.addr, length)) return ErrDescriptor;
      end
    end
    return ErrOk;
  endfunction

  // Tag check of one source slot
  function int unsigned check_source(int unsigned slot, int unsigned set, int domain);
    if (!slots[slot].valid || slots[slot].set != set) return ErrSlot;
    if (domain >= 0 && slots[slot].domain != domain) return ErrDomain;
    return ErrOk;
  endfunction

  function void write_slot(int unsigned slot, int unsigned set, int unsigned domain,
                           const ref u64_t data[]);
    slots[slot].valid = 1;
    slots[slot].set = set;
    slots[slot].domain = domain;
    slots[slot].data = data;
  endfunction

  // COMMANDS
  function int unsigned run_param(ond_tb_command cmd);
    u64_t p = mem_word(cmd.addr);
    u64_t psi = mem_word(cmd.addr + 4);
    u64_t log_n = mem_word(cmd.addr + 8);
    u64_t p_inv_neg = mem_word(cmd.addr + 12);
    u64_t radix = u64_t'(1) << ModulusBits;
    int unsigned response = mem.response(cmd.addr, 16);
    ond_tb_param_set set = sets[cmd.set];

    set.valid = 0;
    foreach (slots[s]) begin
      if (slots[s].valid && slots[s].set == cmd.set) slots[s].valid = 0;
    end
    if (response == RespSlverr) return ErrSlverr;
    if (response == RespDecerr) return ErrDecerr;

    if (p[0] == 0 || p < 3 || p >= radix) return ErrParamCheck;
    if (log_n < MinLogN || log_n > MaxLogN) return ErrParamCheck;
    if (p % (u64_t'(2) << log_n) != 1) return ErrParamCheck;
    if (psi >= p || mod_pow(psi, u64_t'(1) << log_n, p) != p - 1) return ErrParamCheck;
    if (((p * p_inv_neg) & (radix - 1)) != radix - 1) return ErrParamCheck;

    set.p = p;
    set.psi = psi;
    set.log_n = int'(log_n);
    set.p_inv_neg = p_inv_neg;
    set.valid = 1;
    return ErrOk;
  endfunction

  function u64_t mem_word(u64_t addr);
    u64_t value = 0;
    for (int i = 0; i < 4; i++) value |= u64_t'(read8(addr + u64_t'(i))) << (8 * i);
    return value;
  endfunction

  function int unsigned run_load(ond_tb_command cmd, int unsigned set_id);
    ond_tb_param_set set = sets[set_id];
    int unsigned n = 1 << set.log_n;
    int unsigned response = mem.response(cmd.addr, n * cmd.width / 8);
    u64_t values[];
    u64_t data[] = new[n];
    if (response == RespSlverr) return ErrSlverr;
    if (response == RespDecerr) return ErrDecerr;
    read_coefs(cmd.addr, cmd.width, n, values);
    foreach (values[i]) begin
      if (values[i] >= set.p) return ErrOperand;
    end
    for (int unsigned k = 0; k < n; k++) begin
      if (cmd.domain == DomainNtt && cmd.order == 0) data[k] = values[bit_reverse(k, set.log_n)];
      else data[k] = values[k];
    end
    write_slot(cmd.dst, set_id, cmd.domain, data);
    return ErrOk;
  endfunction

  // A STORE fills staging only; memory changes at the commit
  function int unsigned run_store(ond_tb_command cmd, int unsigned set_id, int command,
                                  ond_tb_expect expect_q);
    ond_tb_param_set set = sets[set_id];
    int unsigned n = 1 << set.log_n;
    int unsigned length = n * cmd.width / 8;
    int unsigned error = check_source(cmd.src_a, set_id, int'(cmd.domain));
    ond_tb_store store;
    u64_t accumulator = 0;
    int unsigned count = 0;
    int unsigned position = 0;
    if (error != ErrOk) return error;

    store = new();
    store.addr = cmd.addr;
    store.width = cmd.width;
    store.length = length;
    store.command = command;
    store.p = set.p;
    store.values = new[n];
    for (int unsigned i = 0; i < n; i++) begin
      if (cmd.domain == DomainNtt && cmd.order == 0) begin
        store.values[i] = slots[cmd.src_a].data[bit_reverse(i, set.log_n)];
      end else begin
        store.values[i] = slots[cmd.src_a].data[i];
      end
    end

    store.image = new[length];
    store.previous = new[length];
    for (int unsigned i = 0; i < length; i++) store.previous[i] = read8(cmd.addr + u64_t'(i));
    foreach (store.values[i]) begin
      accumulator |= store.values[i] << count;
      count += cmd.width;
      while (count >= 8) begin
        store.image[position] = accumulator[7:0];
        position++;
        accumulator >>= 8;
        count -= 8;
      end
    end
    store.written = 0;
    store.unchanged_end = length;
    expect_q.stores.push_back(store);
    return ErrOk;
  endfunction

  // STOREs of a failed job that never reached staging keep their old bytes too
  function void unstaged_stores(ond_tb_job job, ond_tb_expect expect_q);
    bit staged[int];
    int unsigned n;
    if (job.count > job.commands.size() || !sets[job.set].valid) return;
    n = 1 << sets[job.set].log_n;
    foreach (expect_q.stores[k]) staged[expect_q.stores[k].command] = 1;
    for (int c = 0; c < job.count; c++) begin
      ond_tb_command cmd = job.commands[c];
      ond_tb_store   store;
      if (cmd.opcode != OpStore || cmd.width < 12 || cmd.width > 32 || staged.exists(c)) continue;
      store = new();
      store.addr = cmd.addr;
      store.width = cmd.width;
      store.length = n * cmd.width / 8;
      store.command = c;
      store.p = sets[job.set].p;
      store.previous = new[store.length];
      for (int unsigned i = 0; i < store.length; i++)
      store.previous[i] = read8(cmd.addr + u64_t'(i));
      store.written = 0;
      store.unchanged_end = store.length;
      expect_q.stores.push_back(store);
    end
  endfunction

  // COMMIT
  // The STOREs go out in command order as INCR bursts of up to 16 beats that
  // never cross 4 KB. The memory answers a burst with an error if any of its
  // beats touches an error region, and then writes none of it.
  function int unsigned commit(ond_tb_expect expect_q, ref int command);
    foreach (expect_q.stores[k]) begin
      ond_tb_store store = expect_q.stores[k];
      u64_t first_beat = store.addr & ~u64_t'(AxiBytes - 1);
      int unsigned beats = store_beats(store.addr, store.width, store.values.size());
      int unsigned beat = 0;
      while (beat < beats) begin
        u64_t burst_addr = first_beat + u64_t'(beat) * AxiBytes;
        int unsigned to_boundary = int'((64'h1000 - burst_addr % 64'h1000) / AxiBytes);
        int unsigned length = beats - beat;
        int unsigned response;
        if (length > MaxBurstBeats) length = MaxBurstBeats;
        if (length > to_boundary) length = to_boundary;
        response = mem.response(burst_addr, u64_t'(length) * AxiBytes);
        if (response != RespOkay) begin
          u64_t burst_end = burst_addr + u64_t'(length) * AxiBytes;
          store.written = (burst_addr > store.addr) ? int'(burst_addr - store.addr) : 0;
          store.unchanged_end = int'(burst_end - store.addr);
          if (store.unchanged_end > store.length) store.unchanged_end = store.length;
          store.loose = 1;
          apply_store(expect_q, k, store.written);
          for (int later = k + 1; later < expect_q.stores.size(); later++) begin
            expect_q.stores[later].unchanged_end = 0;
            expect_q.stores[later].loose = 1;
          end
          command = int'(store.command);
          expect_q.record.partial = 1;
          return (response == RespSlverr) ? ErrSlverr : ErrDecerr;
        end
        beat += length;
      end
      store.written = store.length;
      store.unchanged_end = store.length;
      apply_store(expect_q, k, store.length);
    end
    return ErrOk;
  endfunction

  // Writes the first bytes of a committed STORE into the image. A later STORE
  // of the same job wins where ranges meet, so earlier images are patched too.
  function void apply_store(ond_tb_expect expect_q, int unsigned k, int unsigned bytes);
    ond_tb_store store = expect_q.stores[k];
    for (int unsigned i = 0; i < bytes; i++) begin
      u64_t addr = store.addr + u64_t'(i);
      image[addr] = store.image[i];
      for (int unsigned j = 0; j < k; j++) begin
        ond_tb_store earlier = expect_q.stores[j];
        if (addr >= earlier.addr && addr < earlier.addr + u64_t'(earlier.length)) begin
          earlier.image[addr-earlier.addr] = store.image[i];
        end
      end
    end
  endfunction

  function int unsigned run_compute(ond_tb_command cmd, int unsigned set_id);
    ond_tb_param_set set = sets[set_id];
    int unsigned n = 1 << set.log_n;
    u64_t p = set.p;
    u64_t result[] = new[n];
    int unsigned error;
    int unsigned domain;
    case (cmd.opcode)
      OpNtt: begin
        error = check_source(cmd.src_a, set_id, DomainCoef);
        if (error != ErrOk) return error;
        result = slots[cmd.src_a].data;
        forward(result, p, set.psi, set.log_n);
        domain = DomainNtt;
      end
      OpIntt: begin
        error = check_source(cmd.src_a, set_id, DomainNtt);
        if (error != ErrOk) return error;
        result = slots[cmd.src_a].data;
        inverse(result, p, set.psi, set.log_n);
        domain = DomainCoef;
      end
      OpPmul, OpPmac: begin
        error = check_source(cmd.src_a, set_id, DomainNtt);
        if (error == ErrOk) error = check_source(cmd.src_b, set_id, DomainNtt);
        if (error == ErrOk && cmd.opcode == OpPmac)
          error = check_source(cmd.dst, set_id, DomainNtt);
        if (error != ErrOk) return error;
        for (int unsigned k = 0; k < n; k++) begin
          result[k] = mod_mul(slots[cmd.src_a].data[k], slots[cmd.src_b].data[k], p);
          if (cmd.opcode == OpPmac) result[k] = mod_add(result[k], slots[cmd.dst].data[k], p);
        end
        domain = DomainNtt;
      end
      default: begin
        error = check_source(cmd.src_a, set_id, -1);
        if (error == ErrOk) error = check_source(cmd.src_b, set_id, -1);
        if (error != ErrOk) return error;
        if (slots[cmd.src_a].domain != slots[cmd.src_b].domain) return ErrDomain;
        for (int unsigned k = 0; k < n; k++) begin
          if (cmd.opcode == OpAdd) begin
            result[k] = mod_add(slots[cmd.src_a].data[k], slots[cmd.src_b].data[k], p);
          end else begin
            result[k] = mod_sub(slots[cmd.src_a].data[k], slots[cmd.src_b].data[k], p);
          end
        end
        domain = slots[cmd.src_a].domain;
      end
    endcase
    write_slot(cmd.dst, set_id, domain, result);
    return ErrOk;
  endfunction

  // JOB
  function ond_tb_expect execute(ond_tb_job job, int unsigned ring, int unsigned index,
                                 int unsigned ring_mask = 'h3FF, int unsigned attempt = 0);
    ond_tb_expect expect_q = new();
    int command = 0;
    bit command_defined = 1;
    int unsigned error;
    expect_q.record.ring = ring;
    expect_q.record.index = index & 16'hFFFF;
    expect_q.record.tag = job.tag & 16'hFFFF;
    expect_q.record.attempt = attempt;
    expect_q.check_slots = 1;
    expect_q.job = job;
    expect_q.ring_mask = ring_mask;
    foreach (slots[s]) expect_q.start_slots[s] = slots[s].copy();
    foreach (sets[i]) expect_q.start_sets_valid[i] = sets[i].valid;

    error = check_static(job, ring_mask, command, command_defined);
    if (error == ErrOk) begin
      for (int c = 0; c < job.count; c++) begin
        ond_tb_command cmd = job.commands[c];
        command = c;
        case (cmd.opcode)
          OpParam: error = run_param(cmd);
          OpLoad:  error = run_load(cmd, job.set);
          OpStore: error = run_store(cmd, job.set, c, expect_q);
          default: error = run_compute(cmd, job.set);
        endcase
        if (error != ErrOk) break;
      end
    end
    if (error == ErrOk) error = commit(expect_q, command);
    if (error != ErrOk) unstaged_stores(job, expect_q);

    expect_q.record.error = error;
    if (error != ErrOk) begin
      // Ring masks isolate rings, so a slot outside the mask is never scrubbed
      int unsigned mask = destination_mask(job) & ring_mask & 'hFF;
      expect_q.record.command = command;
      expect_q.check_command = command_defined;
      expect_q.check_slots = (error != ErrDescriptor);
      expect_q.record.slots = mask;
      foreach (slots[s]) begin
        if (mask[s]) slots[s].valid = 0;
      end
    end
    return expect_q;
  endfunction

  // FAULTS
  // An attempt that a detector ended before its commit: back to the state the
  // job started from, with its destinations scrubbed and memory untouched.
  // Only valid while the faulted job is the last one the model ran.
  function void fault_before_commit(ond_tb_expect expect_q);
    int unsigned mask = destination_mask(expect_q.job) & expect_q.ring_mask & 'hFF;
    foreach (slots[s]) slots[s] = expect_q.start_slots[s].copy();
    foreach (sets[i]) sets[i].valid = expect_q.start_sets_valid[i];
    foreach (expect_q.stores[k]) begin
      ond_tb_store store = expect_q.stores[k];
      for (int unsigned i = 0; i < store.length; i++) begin
        image[store.addr+u64_t'(i)] = store.previous[i];
      end
    end
    foreach (slots[s]) begin
      if (mask[s]) slots[s].valid = 0;
    end
  endfunction

  // The second attempt of a job whose first ended with FAULT before its commit
  function ond_tb_expect retry(ond_tb_expect first);
    fault_before_commit(first);
    return execute(first.job, first.record.ring, first.record.index, first.ring_mask, 1);
  endfunction

  // Memory now holds these bytes, or the testbench has written over them
  function void forget(u64_t addr, u64_t length);
    for (u64_t i = 0; i < length; i++) image.delete(addr + i);
  endfunction

  // Current contents of a slot, in slot position order
  function void slot_data(int unsigned slot, ref u64_t data[]);
    data = slots[slot].data;
  endfunction
endclass
