// COMMANDS AND DESCRIPTORS
class ond_tb_command;
  int unsigned opcode;
  int unsigned dst;
  int unsigned src_a;
  int unsigned src_b;
  int unsigned width;
  int unsigned domain;
  int unsigned order;
  int unsigned set;
  u64_t addr;

  function new(int unsigned opcode = 0, int unsigned dst = 0, int unsigned src_a = 0,
               int unsigned src_b = 0);
    this.opcode = opcode;
    this.dst = dst;
    this.src_a = src_a;
    this.src_b = src_b;
    width = 32;
  endfunction

  function logic [31:0] word0();
    logic [31:0] word = '0;
    word[3:0] = opcode[3:0];
    word[6:4] = dst[2:0];
    word[10:8] = src_a[2:0];
    word[14:12] = src_b[2:0];
    word[21:16] = width[5:0];
    word[24] = domain[0];
    word[25] = order[0];
    word[28] = set[0];
    return word;
  endfunction

  function bit reads_a();
    return opcode inside {OpStore, OpNtt, OpIntt, OpPmul, OpPmac, OpAdd, OpSub};
  endfunction

  function bit reads_b();
    return opcode inside {OpPmul, OpPmac, OpAdd, OpSub};
  endfunction

  function bit writes_dst();
    return opcode inside {OpLoad, OpNtt, OpIntt, OpPmul, OpPmac, OpAdd, OpSub};
  endfunction

  function string describe();
    return $sformatf(
        "op %0d dst %0d a %0d b %0d width %0d domain %0d order %0d set %0d addr %h",
        opcode,
        dst,
        src_a,
        src_b,
        width,
        domain,
        order,
        set,
        addr
    );
  endfunction
endclass

class ond_tb_job;
  int unsigned tag;
  int unsigned count;  // header COUNT, normally the number of commands
  int unsigned set;
  ond_tb_command commands[$];

  function new(int unsigned tag = 0, int unsigned set = 0);
    this.tag = tag;
    this.set = set;
    count = 0;
  endfunction

  function ond_tb_command add(int unsigned opcode, int unsigned dst = 0, int unsigned src_a = 0,
                              int unsigned src_b = 0);
    ond_tb_command command = new(opcode, dst, src_a, src_b);
    commands.push_back(command);
    count = commands.size();
    return command;
  endfunction

  function ond_tb_command load(int unsigned dst, u64_t addr, int unsigned width = 32,
                               int unsigned domain = DomainCoef, int unsigned order = 0);
    ond_tb_command command = add(OpLoad, dst);
    command.addr   = addr;
    command.width  = width;
    command.domain = domain;
    command.order  = order;
    return command;
  endfunction

  function ond_tb_command store(int unsigned src, u64_t addr, int unsigned width = 32,
                                int unsigned domain = DomainCoef, int unsigned order = 0);
    ond_tb_command command = add(OpStore, 0, src);
    command.addr   = addr;
    command.width  = width;
    command.domain = domain;
    command.order  = order;
    return command;
  endfunction

  function ond_tb_command param(int unsigned set, u64_t addr);
    ond_tb_command command = add(OpParam);
    command.set  = set;
    command.addr = addr;
    return command;
  endfunction

  function void write(ond_tb_mem mem, u64_t addr);
    logic [31:0] header = '0;
    header[15:0] = tag[15:0];
    header[18:16] = count[2:0];
    header[20] = set[0];
    mem.fill(addr, DescriptorBytes, 8'h00);
    mem.write32(addr, header);
    foreach (commands[c]) begin
      u64_t base = addr + 16 * (c + 1);
      mem.write32(base, commands[c].word0());
      mem.write32(base + 8, commands[c].addr[31:0]);
      mem.write32(base + 12, commands[c].addr[63:32]);
    end
  endfunction
endclass

// COMPLETION RECORD
class ond_tb_record;
  int unsigned error;
  int unsigned detector;
  int unsigned command;
  int unsigned partial;
  int unsigned ring;
  int unsigned attempt;
  int unsigned index;
  int unsigned tag;
  int unsigned slots;
  int unsigned sets;
  int unsigned ecc;
  int unsigned cycles;

  function void decode(logic [31:0] word0, logic [31:0] word1, logic [31:0] word2,
                       logic [31:0] word3);
    error = word0[7:0];
    detector = word0[11:8];
    command = word0[14:12];
    partial = word0[15];
    ring = word0[17:16];
    attempt = word0[18];
    index = word1[15:0];
    tag = word1[31:16];
    slots = word2[7:0];
    sets = word2[9:8];
    ecc = word2[31:16];
    cycles = word3;
  endfunction

  function void read(ond_tb_mem mem, u64_t addr);
    decode(mem.read32(addr), mem.read32(addr + 4), mem.read32(addr + 8), mem.read32(addr + 12));
  endfunction

  function string describe();
    return $sformatf(
        "error %02h detector %0d command %0d partial %0d ring %0d attempt %0d index %0d tag %04h slots %02h sets %0d ecc %0d cycles %0d",
        error,
        detector,
        command,
        partial,
        ring,
        attempt,
        index,
        tag,
        slots,
        sets,
        ecc,
        cycles
    );
  endfunction
endclass
