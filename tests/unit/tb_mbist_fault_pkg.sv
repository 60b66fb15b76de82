// Fault model of a memory array for the memory BIST benches: stuck-at,
// transition, coupling and address-decoder faults on physical words, shared
// by the faulty RAM model and the bench's March reference.
package tb_mbist_fault_pkg;

  localparam int unsigned MAX_WORDS = 64;
  localparam int unsigned MAX_WIDTH = 64;

  typedef logic [MAX_WIDTH-1:0] word_t;

  typedef enum int {
    FAULT_SA0,
    FAULT_SA1,
    // A cell that cannot make the 0 to 1 transition (up) or the 1 to 0 one.
    FAULT_TF_UP,
    FAULT_TF_DOWN,
    // The aggressor cell's transition (rise or fall) inverts the victim, or
    // forces it to a value.
    FAULT_CF_INV,
    FAULT_CF_FORCE,
    // The address reaches another word instead of its own.
    FAULT_AF_OTHER,
    // The address reaches its own word and another one: writes go to both,
    // a read returns the wired AND of the two.
    FAULT_AF_TWO,
    // Data retention: a cell not written for hold_cycles cycles or more
    // reads (and from then on holds) force_value.
    FAULT_RETENTION
  } fault_kind_e;

  // The classes drawn at random; retention faults are placed by hand.
  localparam int unsigned FAULT_KINDS = 8;

  typedef struct {
    fault_kind_e kind;
    // Victim cell (stuck-at, transition, coupling) or the faulty address.
    int unsigned addr;
    int unsigned bit_index;
    // Coupling: the aggressor cell and its triggering transition.
    int unsigned aggr_addr;
    int unsigned aggr_bit;
    bit          aggr_rise;
    bit          force_value;
    // Address decoder: the other word reached.
    int unsigned other_addr;
    // Retention: the hold time after which the cell decays.
    int unsigned hold_cycles;
  } fault_t;

  function automatic string fault_text(fault_t fault);
    case (fault.kind)
      FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN:
      return $sformatf("%s at word %0d bit %0d", fault.kind.name(), fault.addr, fault.bit_index);
      FAULT_RETENTION:
      return $sformatf(
          "%s at word %0d bit %0d, to %0d after %0d cycles",
          fault.kind.name(),
          fault.addr,
          fault.bit_index,
          fault.force_value,
          fault.hold_cycles
      );
      FAULT_CF_INV, FAULT_CF_FORCE:
      return $sformatf(
          "%s victim %0d.%0d aggressor %0d.%0d on %s%s",
          fault.kind.name(),
          fault.addr,
          fault.bit_index,
          fault.aggr_addr,
          fault.aggr_bit,
          fault.aggr_rise ? "rise" : "fall",
          fault.kind == FAULT_CF_FORCE ? $sformatf(
              " to %0d", fault.force_value
          ) : ""
      );
      default:
      return $sformatf(
          "%s address %0d reaches %0d", fault.kind.name(), fault.addr, fault.other_addr
      );
    endcase
  endfunction

  // One memory: physical words and their faults. The same object type is the
  // RAM model's array and the reference's software copy.
  class fault_mem;
    int unsigned depth;
    int unsigned width;
    word_t       cells     [MAX_WORDS];
    fault_t      faults    [        $];
    // Cycle of each word's last write, and the current cycle, set by the
    // owner before each operation (retention faults).
    longint      last_write[MAX_WORDS];
    longint      now;

    function new(int unsigned depth_words, int unsigned width_bits);
      depth = depth_words;
      width = width_bits;
      foreach (cells[i]) cells[i] = '0;
      foreach (last_write[i]) last_write[i] = 0;
      now = 0;
    endfunction

    function automatic word_t mask();
      return (width >= MAX_WIDTH) ? '1 : ((word_t'(1) << width) - word_t'(1));
    endfunction

    // Random contents, as a memory holds after power-up.
    function automatic void randomize_cells();
      for (int unsigned i = 0; i < depth; i++) cells[i] = {$urandom, $urandom} & mask();
    endfunction

    function automatic void copy_from(fault_mem other);
      depth = other.depth;
      width = other.width;
      cells = other.cells;
      faults = other.faults;
      last_write = other.last_write;
      now = other.now;
    endfunction

    function automatic void add_fault(fault_t fault);
      faults.push_back(fault);
    endfunction

    function automatic void clear_faults();
      faults.delete();
    endfunction

    // Physical words reached by a logical address (address-decoder faults).
    function automatic void decode(int unsigned addr, output int unsigned words[$]);
      words.delete();
      foreach (faults[i]) begin
        if (faults[i].addr == addr && faults[i].kind == FAULT_AF_OTHER) begin
          words.push_back(faults[i].other_addr);
          return;
        end
      end
      words.push_back(addr);
      foreach (faults[i]) begin
        if (faults[i].addr == addr && faults[i].kind == FAULT_AF_TWO)
          words.push_back(faults[i].other_addr);
      end
    endfunction

    // Stuck-at cells override whatever the word holds.
    function automatic word_t apply_stuck(int unsigned word, word_t value);
      foreach (faults[i]) begin
        if (faults[i].addr == word) begin
          if (faults[i].kind == FAULT_SA0) value[faults[i].bit_index] = 1'b0;
          if (faults[i].kind == FAULT_SA1) value[faults[i].bit_index] = 1'b1;
        end
      end
      return value;
    endfunction

    function automatic void write_word(int unsigned word, word_t data);
      word_t old_value;
      word_t new_value;
      old_value = cells[word];
      new_value = data & mask();
      foreach (faults[i]) begin
        if (faults[i].addr == word) begin
          if (faults[i].kind == FAULT_TF_UP && !old_value[faults[i].bit_index])
            new_value[faults[i].bit_index] = 1'b0;
          if (faults[i].kind == FAULT_TF_DOWN && old_value[faults[i].bit_index])
            new_value[faults[i].bit_index] = 1'b1;
        end
      end
      new_value        = apply_stuck(word, new_value);
      cells[word]      = new_value;
      last_write[word] = now;
      // Coupling: a transition of an aggressor cell in this word.
      foreach (faults[i]) begin
        if ((faults[i].kind == FAULT_CF_INV || faults[i].kind == FAULT_CF_FORCE)
            && faults[i].aggr_addr == word
            && old_value[faults[i].aggr_bit] != new_value[faults[i].aggr_bit]
            && new_value[faults[i].aggr_bit] == faults[i].aggr_rise) begin
          if (faults[i].kind == FAULT_CF_INV)
            cells[faults[i].addr][faults[i].bit_index] = !cells[faults[i].addr][faults[i].bit_index];
          else cells[faults[i].addr][faults[i].bit_index] = faults[i].force_value;
          cells[faults[i].addr] = apply_stuck(faults[i].addr, cells[faults[i].addr]);
        end
      end
    endfunction

    function automatic void write(int unsigned addr, word_t data);
      int unsigned words[$];
      decode(addr, words);
      foreach (words[i]) write_word(words[i], data);
    endfunction

    // Retention: a cell held too long has decayed.
    function automatic void decay(int unsigned word);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_RETENTION && faults[i].addr == word
            && now - last_write[word] >= longint'(faults[i].hold_cycles)) begin
          cells[word][faults[i].bit_index] = faults[i].force_value;
        end
      end
    endfunction

    function automatic word_t read(int unsigned addr);
      int unsigned words[$];
      word_t value;
      decode(addr, words);
      foreach (words[i]) decay(words[i]);
      value = '1;
      foreach (words[i]) value &= apply_stuck(words[i], cells[words[i]]);
      return value & mask();
    endfunction
  endclass

endpackage
