// Expected behavior of the bonded block's address windows and shell registers
class tb_bond_regs_model;

  // Windows, selected by address bits 13:12
  localparam int BROADCAST = 0;
  localparam int LANE0_WINDOW = 1;
  localparam int LANE1_WINDOW = 2;
  localparam int SHELL_WINDOW = 3;

  // Instance registers that the windows treat apart
  localparam logic [11:0] LANE_STATUS = 12'h00C;
  localparam logic [11:0] LANE_IRQ_STATUS = 12'h010;
  localparam logic [11:0] LANE_ECC_INJECT = 12'h06C;

  // Shell registers
  localparam logic [11:0] SHELL_STATUS_OFFSET = 12'h000;
  localparam logic [11:0] SHELL_FAULT_OFFSET = 12'h004;
  localparam logic [11:0] SHELL_IRQ_STATUS_OFFSET = 12'h008;
  localparam logic [11:0] SHELL_IRQ_ENABLE_OFFSET = 12'h00C;
  localparam logic [11:0] SHELL_COUNTER_OFFSET = 12'h010;
  localparam int unsigned COUNTER_REGISTERS = 4;
  localparam int unsigned SHELL_SOURCES = 5;
  localparam logic [31:0] SHELL_IRQ_ENABLE_RESET_VALUE = 32'h1F;

  // SHELL_STATUS fields and shell interrupt sources
  localparam int unsigned FIELD_LOCKSTEP_FAULT = 0;
  localparam int unsigned FIELD_LANE0_IRQ = 1;
  localparam int unsigned FIELD_LANE1_IRQ = 2;
  localparam int unsigned SOURCE_LOCKSTEP = 0;
  localparam int unsigned SOURCE_LANE0_EARLY = 1;
  localparam int unsigned SOURCE_LANE0_MISSING = 2;
  localparam int unsigned SOURCE_LANE1_EARLY = 3;
  localparam int unsigned SOURCE_LANE1_MISSING = 4;

  // Lockstep groups, one bit each in SHELL_FAULT
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_DEC_OUT = 2;
  localparam int unsigned GROUP_APB = 7;

  bit has_statistics;

  // Expected shell state
  bit lockstep_fault;
  logic [GROUPS-1:0] fault_groups;
  bit [SHELL_SOURCES-1:0] irq_status;
  bit [SHELL_SOURCES-1:0] irq_enable;
  longint unsigned counters[COUNTER_REGISTERS];

  function new(bit statistics = 1'b1);
    has_statistics = statistics;
    reset();
  endfunction

  function void reset();
    lockstep_fault = 1'b0;
    fault_groups = '0;
    irq_status = '0;
    irq_enable = SHELL_IRQ_ENABLE_RESET_VALUE[SHELL_SOURCES-1:0];
    foreach (counters[n]) counters[n] = 0;
  endfunction

  // Registers are decoded on address bits 11:2
  function logic [11:0] word(logic [11:0] offset);
    return {offset[11:2], 2'b00};
  endfunction

  function string shell_name(logic [11:0] offset);
    string names[8] = '{
        "SHELL_STATUS",
        "SHELL_FAULT",
        "SHELL_IRQ_STATUS",
        "SHELL_IRQ_ENABLE",
        "LANE0_EARLY",
        "LANE0_MISSING",
        "LANE1_EARLY",
        "LANE1_MISSING"
    };
    if (!shell_exists(offset)) return $sformatf("shell 0x%03h", offset);
    return names[int'(offset[4:2])];
  endfunction

  static function string group_name(int group);
    string names[GROUPS] = '{
        "dec_desc",
        "llr",
        "dec_out",
        "soft_out",
        "enc_desc",
        "enc_in",
        "enc_out",
        "apb"
    };
    return names[group];
  endfunction

  // Shell window

  function bit shell_exists(logic [11:0] offset);
    return int'(word(offset)) < int'(SHELL_COUNTER_OFFSET) + 4 * COUNTER_REGISTERS;
  endfunction

  // The counters are unmapped without the statistics option
  function bit shell_mapped(logic [11:0] offset);
    if (!shell_exists(offset)) return 1'b0;
    return word(offset) < SHELL_COUNTER_OFFSET || has_statistics;
  endfunction

  function logic [31:0] saturated(longint unsigned count);
    return count > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : count[31:0];
  endfunction

  // Expected read data; an unmapped offset reads zero with PSLVERR
  function logic [31:0] shell_read(logic [11:0] offset, bit lane0_irq, bit lane1_irq,
                                   output bit error);
    logic [31:0] value = '0;
    error = !shell_mapped(offset);
    if (error) return '0;
    case (word(
        offset
    ))
      SHELL_STATUS_OFFSET: begin
        value[FIELD_LOCKSTEP_FAULT] = lockstep_fault;
        value[FIELD_LANE0_IRQ] = lane0_irq;
        value[FIELD_LANE1_IRQ] = lane1_irq;
      end
      SHELL_FAULT_OFFSET: value[GROUPS-1:0] = fault_groups;
      SHELL_IRQ_STATUS_OFFSET: value[SHELL_SOURCES-1:0] = irq_status;
      SHELL_IRQ_ENABLE_OFFSET: value[SHELL_SOURCES-1:0] = irq_enable;
      default: value = saturated(counters[int'(offset[3:2])]);
    endcase
    return value;
  endfunction

  // A write: W1C and enable bits honor the strobe of their byte, read-only registers ignore it,
  // an unmapped offset answers PSLVERR
  function bit shell_write(logic [11:0] offset, logic [31:0] data, logic [3:0] strobe);
    if (!shell_mapped(offset)) return 1'b1;
    if (!strobe[0]) return 1'b0;
    case (word(
        offset
    ))
      SHELL_IRQ_STATUS_OFFSET: irq_status &= ~data[SHELL_SOURCES-1:0];
      SHELL_IRQ_ENABLE_OFFSET: irq_enable = data[SHELL_SOURCES-1:0];
      default: ;
    endcase
    return 1'b0;
  endfunction

  // Instance windows

  // The window itself refuses the write (PSLVERR, no effect, both instances see a read)
  function bit write_refused(int window, logic [11:0] offset);
    case (window)
      BROADCAST: return word(offset) == LANE_ECC_INJECT;
      LANE0_WINDOW, LANE1_WINDOW:
      return word(offset) != LANE_ECC_INJECT && word(offset) != LANE_IRQ_STATUS;
      default: return 1'b0;
    endcase
  endfunction

  // Read data of an instance window from each lane's own answer
  function logic [31:0] window_read(int window, logic [11:0] offset, logic [31:0] lane0_data,
                                    logic [31:0] lane1_data);
    case (window)
      BROADCAST:
      if (word(offset) == LANE_STATUS || word(offset) == LANE_IRQ_STATUS)
        return lane0_data | lane1_data;
      else return lane0_data;
      LANE1_WINDOW: return lane1_data;
      default: return lane0_data;
    endcase
  endfunction

  // Events

  // A decoder pair's last beat has been taken: the flags that reach each lane's status set its
  // sources and count
  function void pair_done(tb_bond_pair pair);
    for (int lane = 0; lane < LANES; lane++)
    if (pair.flags_written(lane))
      flags_written(lane, (pair.flags[lane] & LANE_EARLY) != 0,
                    (pair.flags[lane] & LANE_MISSING) != 0);
  endfunction

  function void flags_written(int lane, bit early, bit missing);
    if (early) begin
      irq_status[lane==0?SOURCE_LANE0_EARLY : SOURCE_LANE1_EARLY] = 1'b1;
      if (has_statistics) counters[2*lane]++;
    end
    if (missing) begin
      irq_status[lane==0?SOURCE_LANE0_MISSING : SOURCE_LANE1_MISSING] = 1'b1;
      if (has_statistics) counters[2*lane+1]++;
    end
  endfunction

  // The first cycle of difference after reset; later ones change nothing
  function void lockstep_difference(logic [GROUPS-1:0] groups);
    if (groups == '0 || lockstep_fault) return;
    fault_groups = groups;
    lockstep_fault = 1'b1;
    irq_status[SOURCE_LOCKSTEP] = 1'b1;
  endfunction

  function void clear_counters();
    foreach (counters[n]) counters[n] = 0;
  endfunction

  function bit shell_irq();
    return |(irq_status & irq_enable);
  endfunction

  function bit irq(bit lane0_irq, bit lane1_irq);
    return lane0_irq || lane1_irq || shell_irq();
  endfunction
endclass
