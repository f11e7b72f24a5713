// SPARSE MEMORY
// Bytes behind the AXI4 memory model. The testbench writes through write8 and
// friends; the model writes through dut_write, which also checks that the DUT
// only ever writes bytes that some job allowed.
typedef struct {
  u64_t first;
  u64_t last;
  int unsigned resp;
  int unsigned owner;
} mem_region_t;

typedef struct {
  u64_t addr;
  u64_t cycle;
  int unsigned resp;
} mem_burst_log_t;

class ond_tb_mem;
  local static ond_tb_mem shared;

  byte unsigned bytes[u64_t];
  mem_region_t allowed[$];
  mem_region_t error_regions[$];
  mem_burst_log_t write_bursts[$];  // last W beat of each write burst
  int unsigned stray_writes;

  static function ond_tb_mem get();
    if (shared == null) shared = new();
    return shared;
  endfunction

  function void clear();
    bytes.delete();
    allowed.delete();
    error_regions.delete();
    write_bursts.delete();
    stray_writes = 0;
  endfunction

  // TESTBENCH ACCESS
  function byte unsigned read8(u64_t addr);
    return bytes.exists(addr) ? bytes[addr] : 8'h00;
  endfunction

  function void write8(u64_t addr, byte unsigned value);
    bytes[addr] = value;
  endfunction

  function logic [31:0] read32(u64_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read8(addr + u64_t'(i));
    return value;
  endfunction

  function void write32(u64_t addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) write8(addr + u64_t'(i), value[8*i+:8]);
  endfunction

  function void fill(u64_t addr, u64_t length, byte unsigned value);
    for (u64_t i = 0; i < length; i++) write8(addr + i, value);
  endfunction

  // REGIONS
  function void allow(u64_t addr, u64_t length, int unsigned owner = 0);
    mem_region_t region;
    region.first = addr;
    region.last  = addr + length - 1;
    region.resp  = RespOkay;
    region.owner = owner;
    allowed.push_back(region);
  endfunction

  function void revoke(int unsigned owner);
    for (int i = allowed.size() - 1; i >= 0; i--) begin
      if (allowed[i].owner == owner) allowed.delete(i);
    end
  endfunction

  function void revoke_all_buffers();
    for (int i = allowed.size() - 1; i >= 0; i--) begin
      if (allowed[i].owner != 0) allowed.delete(i);
    end
  endfunction

  function void add_error(u64_t addr, u64_t length, int unsigned resp);
    mem_region_t region;
    region.first = addr;
    region.last  = addr + length - 1;
    region.resp  = resp;
    region.owner = 0;
    error_regions.push_back(region);
  endfunction

  function void clear_errors();
    error_regions.delete();
  endfunction

  // Response for any access that touches [addr, addr + length)
  function int unsigned response(u64_t addr, u64_t length);
    foreach (error_regions[i]) begin
      if (addr <= error_regions[i].last && addr + length - 1 >= error_regions[i].first) begin
        return error_regions[i].resp;
      end
    end
    return RespOkay;
  endfunction

  function bit is_allowed(u64_t addr);
    foreach (allowed[i]) begin
      if (addr >= allowed[i].first && addr <= allowed[i].last) return 1;
    end
    return 0;
  endfunction

  // DUT ACCESS
  function void dut_write(u64_t addr, byte unsigned value);
    if (!is_allowed(addr)) begin
      stray_writes++;
      if (stray_writes <= 8)
        $display("FAIL: DUT wrote byte %02h outside any allowed buffer at %h", value, addr);
    end
    bytes[addr] = value;
  endfunction

  // COEFFICIENT PACKING
  // WIDTH bits a coefficient, LSB first from any byte address
  function void pack(u64_t addr, int unsigned width, const ref u64_t values[]);
    u64_t accumulator = 0;
    int unsigned count = 0;
    u64_t mask = (u64_t'(1) << width) - 1;
    foreach (values[i]) begin
      accumulator |= (values[i] & mask) << count;
      count += width;
      while (count >= 8) begin
        write8(addr, accumulator[7:0]);
        addr++;
        accumulator >>= 8;
        count -= 8;
      end
    end
    if (count != 0) write8(addr, accumulator[7:0]);
  endfunction

  function void unpack(u64_t addr, int unsigned width, int unsigned count, ref u64_t values[]);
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
endclass
