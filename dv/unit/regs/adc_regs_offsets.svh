// Register offsets and reset values as the register testbench expects them
`ifndef ADC_REGS_OFFSETS_SVH
`define ADC_REGS_OFFSETS_SVH

typedef logic [11:0] reg_offset_t;

localparam reg_offset_t OFF_CTRL = 12'h000;
localparam reg_offset_t OFF_STATUS = 12'h004;
localparam reg_offset_t OFF_THREADS = 12'h008;
localparam reg_offset_t OFF_QUAR_COUNT = 12'h00c;
localparam reg_offset_t OFF_STARVE_LIMIT = 12'h010;
localparam reg_offset_t OFF_WDOG_LIMIT = 12'h014;
localparam reg_offset_t OFF_QUAR_RELEASE = 12'h018;
localparam reg_offset_t OFF_BUILD = 12'h01c;
localparam reg_offset_t OFF_IRQ_STATUS = 12'h020;
localparam reg_offset_t OFF_IRQ_ENABLE = 12'h024;
localparam reg_offset_t OFF_ERRLOG_DATA = 12'h028;
localparam reg_offset_t OFF_ERRLOG_POP = 12'h02c;
localparam reg_offset_t OFF_ERRLOG_STATUS = 12'h030;
localparam reg_offset_t OFF_THREAD_EN = 12'h040;
localparam reg_offset_t OFF_QUAR_STATUS = 12'h060;
localparam reg_offset_t OFF_CNT_DISPATCH = 12'h100;
localparam reg_offset_t OFF_CNT_REC = 12'h110;
localparam reg_offset_t OFF_CNT_RETAG = 12'h130;
localparam reg_offset_t OFF_CNT_SEM_GRANT = 12'h134;
localparam reg_offset_t OFF_CNT_SEM_AUTO_RELEASE = 12'h138;
localparam reg_offset_t OFF_CNT_ERR = 12'h140;

localparam logic [31:0] RESET_CTRL = 32'h0000_0001;
localparam logic [31:0] RESET_STARVE_LIMIT = 32'h0000_0008;
localparam logic [31:0] RESET_WDOG_LIMIT = 32'h0001_0000;
localparam logic [31:0] RESET_THREAD_EN = 32'hffff_ffff;
localparam logic [31:0] RESET_BUILD_INGRESS = 32'h0040_0100;
localparam logic [31:0] RESET_BUILD_EGRESS = 32'h0100_0801;

// Field bits and positions
localparam logic [31:0] MASK_IRQ = 32'h0001_ffff;
localparam int unsigned IRQ_LOG_OVERFLOW = 16;
localparam int unsigned ERRLOG_OVERFLOW = 8;

typedef enum int {
  KIND_RW,
  KIND_COUNTER,
  KIND_RO,
  KIND_WO,
  KIND_W1C
} reg_kind_e;

typedef struct {
  string       name;
  reg_offset_t offset;
  reg_kind_e   kind;
  logic [31:0] mask;
  bit          has_reset;
  logic [31:0] reset;
} reg_entry_t;

localparam int unsigned REG_SINGLES = 13;
localparam int unsigned REG_THREAD_WORDS = 8;
localparam int unsigned REG_REC_KINDS = 5;
localparam int unsigned REG_ERR_KINDS = 16;
localparam int unsigned REG_COUNTERS = 3 + REG_REC_KINDS + 3 + REG_ERR_KINDS;
localparam int unsigned REG_COUNT = REG_SINGLES + 2 * REG_THREAD_WORDS + REG_COUNTERS;

// Every register in offset order
function automatic reg_entry_t reg_entry(int unsigned index, bit egress);
  automatic string rec_names[REG_REC_KINDS] = '{"ENQUEUE", "DROP", "TIMEOUT", "FLUSH", "MALFORMED"};
  automatic string dispatch_names[3] = '{"DATA", "CTRL", "TIMER"};
  automatic string sem_names[3] = '{"RETAG", "SEM_GRANT", "SEM_AUTO_RELEASE"};
  automatic
  reg_offset_t
  sem_offsets[3] = '{OFF_CNT_RETAG, OFF_CNT_SEM_GRANT, OFF_CNT_SEM_AUTO_RELEASE};
  reg_entry_t entry;
  int unsigned i;
  entry.has_reset = 1'b1;
  entry.reset = '0;
  entry.mask = '1;
  case (index)
    0: entry = '{"CTRL", OFF_CTRL, KIND_RW, 32'h0000_0001, 1'b1, RESET_CTRL};
    1: entry = '{"STATUS", OFF_STATUS, KIND_RO, 32'h0000_0001, 1'b1, '0};
    2: entry = '{"THREADS", OFF_THREADS, KIND_RO, 32'h01ff_01ff, 1'b0, '0};
    3: entry = '{"QUAR_COUNT", OFF_QUAR_COUNT, KIND_RO, 32'h0000_01ff, 1'b1, '0};
    4:
    entry = '{"STARVE_LIMIT", OFF_STARVE_LIMIT, KIND_RW, 32'h0000_00ff, 1'b1, RESET_STARVE_LIMIT};
    5: entry = '{"WDOG_LIMIT", OFF_WDOG_LIMIT, KIND_RW, 32'h000f_ffff, 1'b1, RESET_WDOG_LIMIT};
    6: entry = '{"QUAR_RELEASE", OFF_QUAR_RELEASE, KIND_WO, 32'h0000_00ff, 1'b1, '0};
    7: begin
      entry = '{"BUILD", OFF_BUILD, KIND_RO, '1, 1'b1, RESET_BUILD_INGRESS};
      if (egress) entry.reset = RESET_BUILD_EGRESS;
    end
    8: entry = '{"IRQ_STATUS", OFF_IRQ_STATUS, KIND_W1C, MASK_IRQ, 1'b1, '0};
    9: entry = '{"IRQ_ENABLE", OFF_IRQ_ENABLE, KIND_RW, MASK_IRQ, 1'b1, '0};
    10: entry = '{"ERRLOG_DATA", OFF_ERRLOG_DATA, KIND_RO, 32'hf0ff_ffff, 1'b1, '0};
    11: entry = '{"ERRLOG_POP", OFF_ERRLOG_POP, KIND_WO, '0, 1'b0, '0};
    12: entry = '{"ERRLOG_STATUS", OFF_ERRLOG_STATUS, KIND_RO, 32'h0000_013f, 1'b1, '0};
    default: begin
      i = index - REG_SINGLES;
      if (i < REG_THREAD_WORDS) begin
        entry = '{
            $sformatf("THREAD_EN%0d", i),
            OFF_THREAD_EN + reg_offset_t'(4 * i),
            KIND_RW,
            '1,
            1'b1,
            RESET_THREAD_EN
        };
      end else if (i < 2 * REG_THREAD_WORDS) begin
        i = i - REG_THREAD_WORDS;
        entry = '{
            $sformatf("QUAR_STATUS%0d", i),
            OFF_QUAR_STATUS + reg_offset_t'(4 * i),
            KIND_RO,
            '1,
            1'b1,
            '0
        };
      end else begin
        i = i - 2 * REG_THREAD_WORDS;
        entry.kind = KIND_COUNTER;
        entry.mask = '1;
        entry.has_reset = 1'b1;
        entry.reset = '0;
        if (i < 3) begin
          entry.name   = {"CNT_DISPATCH_", dispatch_names[i]};
          entry.offset = OFF_CNT_DISPATCH + reg_offset_t'(4 * i);
        end else if (i < 3 + REG_REC_KINDS) begin
          entry.name   = {"CNT_REC_", rec_names[i-3]};
          entry.offset = OFF_CNT_REC + reg_offset_t'(4 * (i - 3));
        end else if (i < 6 + REG_REC_KINDS) begin
          entry.name   = {"CNT_", sem_names[i-3-REG_REC_KINDS]};
          entry.offset = sem_offsets[i-3-REG_REC_KINDS];
        end else begin
          i = i - 6 - REG_REC_KINDS;
          entry.name = $sformatf("CNT_ERR%0d", i);
          entry.offset = OFF_CNT_ERR + reg_offset_t'(4 * i);
        end
      end
    end
  endcase
  return entry;
endfunction

`endif
