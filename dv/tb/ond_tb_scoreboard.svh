// SCOREBOARD
// Checks each completion record against the model's expectation and each
// stored buffer byte for byte against the model's image.
class ond_tb_scoreboard;
  ond_tb_mem   mem;
  int unsigned records;
  int unsigned detector_events;  // detector activity seen since the last record

  function new(ond_tb_mem mem);
    this.mem = mem;
  endfunction

  function void field(string what, int unsigned seen, int unsigned expected, string label);
    ond_tb_report::check(seen == expected, $sformatf(
                         "%s: %s is %0h, expected %0h", label, what, seen, expected));
  endfunction

  function void check_record(ond_tb_expect expect_q, ond_tb_record record, string label);
    records++;
    field("ERROR", record.error, expect_q.record.error, label);
    field("RING", record.ring, expect_q.record.ring, label);
    field("INDEX", record.index, expect_q.record.index, label);
    if (expect_q.check_tag) field("TAG", record.tag, expect_q.record.tag, label);
    field("ATTEMPT", record.attempt, expect_q.record.attempt, label);
    field("DETECTOR", record.detector, 0, label);
    if (expect_q.check_partial) field("PARTIAL", record.partial, expect_q.record.partial, label);
    field("ECC", record.ecc, 0, label);
    if (expect_q.check_command && expect_q.record.error != ErrOk) begin
      field("COMMAND", record.command, expect_q.record.command, label);
    end
    if (expect_q.check_slots) field("SLOTS", record.slots, expect_q.record.slots, label);
    if (expect_q.record.error == ErrOk) field("SETS", record.sets, 0, label);

    // A success record must not cover an attempt in which a detector fired
    if (record.error == ErrOk) begin
      ond_tb_report::check(detector_events == 0, $sformatf(
                           "%s: success record after %0d detector events", label, detector_events));
    end
    detector_events = 0;

    if (record.error == ErrOk && expect_q.record.error == ErrOk) begin
      foreach (expect_q.stores[i]) check_store(expect_q.stores[i], label);
    end else if (record.error == expect_q.record.error) begin
      foreach (expect_q.stores[i]) check_failed_store(expect_q.stores[i], label);
    end
  endfunction

  // Bytes of a STORE in a job that ended in an error
  function void check_failed_store(ond_tb_store store, string label);
    int unsigned missing = 0;
    int unsigned changed = 0;
    int unsigned stray = 0;
    for (int unsigned i = 0; i < store.length; i++) begin
      byte unsigned seen = mem.read8(store.addr + u64_t'(i));
      if (i < store.written) begin
        if (seen != store.image[i]) missing++;
      end else if (i < store.unchanged_end || !store.loose) begin
        if (seen != store.previous[i]) changed++;
      end else if (seen != store.previous[i] && seen != store.image[i]) begin
        stray++;
      end
    end
    ond_tb_report::check(missing == 0, $sformatf(
                         "%s: store at %h lacks %0d of the %0d bytes written before the error",
                         label,
                         store.addr,
                         missing,
                         store.written
                         ));
    ond_tb_report::check(changed == 0, $sformatf(
                         "%s: store at %h changed %0d bytes that must keep their old value",
                         label,
                         store.addr,
                         changed
                         ));
    ond_tb_report::check(
        stray == 0, $sformatf(
        "%s: store at %h has %0d bytes that are neither old nor new", label, store.addr, stray));
  endfunction

  function void check_store(ond_tb_store store, string label);
    int unsigned wrong = 0;
    int unsigned first_wrong = 0;
    u64_t values[];
    int unsigned out_of_range = 0;
    for (int unsigned i = 0; i < store.length; i++) begin
      if (mem.read8(store.addr + u64_t'(i)) != store.image[i]) begin
        if (wrong == 0) first_wrong = i;
        wrong++;
      end
    end
    ond_tb_report::check(wrong == 0, $sformatf(
                         "%s: store at %h has %0d of %0d bytes wrong, first at byte %0d (%02h, expected %02h)",
                         label,
                         store.addr,
                         wrong,
                         store.length,
                         first_wrong,
                         mem.read8(
                             store.addr + u64_t'(first_wrong)
                         ),
                         store.image[first_wrong]
                         ));
    mem.unpack(store.addr, store.width, store.values.size(), values);
    foreach (values[i]) begin
      if (values[i] >= store.p) out_of_range++;
    end
    ond_tb_report::check(
        out_of_range == 0, $sformatf(
        "%s: store at %h holds %0d coefficients not below p", label, store.addr, out_of_range));
  endfunction

  function void final_checks();
    ond_tb_report::check(mem.stray_writes == 0, $sformatf(
                         "%0d bytes written outside every allowed buffer", mem.stray_writes));
  endfunction
endclass
