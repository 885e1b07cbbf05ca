// Cell array and fault tables shared by the SRAM macro models. The including
// module provides DEPTH, PW and AW.

localparam int unsigned MAX_COUPLINGS = 64;

typedef struct {
  int unsigned arow;
  int unsigned abit;
  int unsigned vrow;
  int unsigned vbit;
  bit          trigger;
  int unsigned effect;
} coupling_t;

logic [PW-1:0] cells[DEPTH] = '{default: '0};
bit [PW-1:0] stuck_mask[DEPTH];
bit [PW-1:0] stuck_value[DEPTH];
bit [PW-1:0] rise_mask[DEPTH];
bit [PW-1:0] fall_mask[DEPTH];
bit alias_valid[DEPTH];
int unsigned alias_target[DEPTH];
bit aggressor_row[DEPTH];
coupling_t couplings[MAX_COUPLINGS];
int unsigned num_couplings;
int unsigned num_reads;
int unsigned num_writes;
bit x_check = 1'b1;

function automatic bit row_ok(int row, string what);
  if (row < 0 || row >= DEPTH) begin
    $error("%m: %s row %0d outside 0..%0d", what, row, DEPTH - 1);
    return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit bit_ok(int bit_idx, string what);
  if (bit_idx < 0 || bit_idx >= PW) begin
    $error("%m: %s bit %0d outside 0..%0d", what, bit_idx, PW - 1);
    return 1'b0;
  end
  return 1'b1;
endfunction

// fault api
function automatic void clear_faults();
  for (int row = 0; row < DEPTH; row++) begin
    stuck_mask[row] = '0;
    stuck_value[row] = '0;
    rise_mask[row] = '0;
    fall_mask[row] = '0;
    alias_valid[row] = 1'b0;
    aggressor_row[row] = 1'b0;
  end
  num_couplings = 0;
endfunction

function automatic void add_stuck(int row, int bit_idx, bit value);
  if (!row_ok(row, "stuck-at") || !bit_ok(bit_idx, "stuck-at")) return;
  stuck_mask[row][bit_idx]  = 1'b1;
  stuck_value[row][bit_idx] = value;
endfunction

function automatic void add_transition(int row, int bit_idx, bit rising);
  if (!row_ok(row, "transition") || !bit_ok(bit_idx, "transition")) return;
  if (rising) rise_mask[row][bit_idx] = 1'b1;
  else fall_mask[row][bit_idx] = 1'b1;
endfunction

function automatic void add_coupling(int arow, int abit, int vrow, int vbit, int trigger,
                                     int effect);
  if (!row_ok(arow, "aggressor") || !bit_ok(abit, "aggressor")) return;
  if (!row_ok(vrow, "victim") || !bit_ok(vbit, "victim")) return;
  if (trigger < 0 || trigger > 1 || effect < 0 || effect > 2) begin
    $error("%m: coupling trigger %0d or effect %0d out of range", trigger, effect);
    return;
  end
  if (num_couplings == MAX_COUPLINGS) begin
    $error("%m: more than %0d coupling faults", MAX_COUPLINGS);
    return;
  end
  couplings[num_couplings] = '{arow, abit, vrow, vbit, trigger[0], effect};
  num_couplings++;
  aggressor_row[arow] = 1'b1;
endfunction

function automatic void add_addr_alias(int from_row, int to_row);
  if (!row_ok(from_row, "alias source") || !row_ok(to_row, "alias target")) return;
  alias_valid[from_row]  = 1'b1;
  alias_target[from_row] = to_row;
endfunction

// backdoor access, no fault acts on it
function automatic void fill(logic [PW-1:0] value);
  for (int row = 0; row < DEPTH; row++) cells[row] = value;
endfunction

function automatic void poke(int row, logic [PW-1:0] value);
  if (row_ok(row, "poke")) cells[row] = value;
endfunction

function automatic logic [PW-1:0] peek(int row);
  if (!row_ok(row, "peek")) return 'x;
  return (cells[row] & ~stuck_mask[row]) | (stuck_value[row] & stuck_mask[row]);
endfunction

function automatic int unsigned reads();
  return num_reads;
endfunction

function automatic int unsigned writes();
  return num_writes;
endfunction

function automatic void clear_counts();
  num_reads  = 0;
  num_writes = 0;
endfunction

function automatic void set_x_check(bit on);
  x_check = on;
endfunction

// port side
function automatic logic [PW-1:0] port_read(logic [AW-1:0] addr);
  num_reads++;
  if (x_check && $isunknown(addr)) begin
    $error("%m: read address is unknown");
    return 'x;
  end
  if (int'(addr) >= DEPTH) begin
    $error("%m: read of row %0d beyond depth %0d", addr, DEPTH);
    return 'x;
  end
  return peek(alias_valid[addr] ? alias_target[addr] : int'(addr));
endfunction

// Stuck cells keep their stored value, so a stuck aggressor never triggers a
// coupling. Coupling effects are not writes: they trigger no further coupling
// and ignore the victim's transition fault.
function automatic void port_write(logic [AW-1:0] addr, logic [PW-1:0] data);
  int unsigned row;
  logic [PW-1:0] stored;
  logic [PW-1:0] updated;
  num_writes++;
  if (x_check && $isunknown(addr)) begin
    $error("%m: write address is unknown");
    return;
  end
  if (int'(addr) >= DEPTH) begin
    $error("%m: write of row %0d beyond depth %0d", addr, DEPTH);
    return;
  end
  row = alias_valid[addr] ? alias_target[addr] : int'(addr);
  stored = cells[row];

  // transition and stuck-at cells
  updated = data;
  updated = (updated & ~rise_mask[row]) | (updated & stored & rise_mask[row]);
  updated = (updated & ~fall_mask[row]) | ((updated | stored) & fall_mask[row]);
  updated = (updated & ~stuck_mask[row]) | (stored & stuck_mask[row]);
  cells[row] = updated;

  // coupling
  if (!aggressor_row[row]) return;
  for (int i = 0; i < num_couplings; i++) begin
    coupling_t c;
    c = couplings[i];
    if (c.arow != row) continue;
    if (c.trigger ? (stored[c.abit] === 1'b1 && updated[c.abit] === 1'b0)
                  : (stored[c.abit] === 1'b0 && updated[c.abit] === 1'b1)) begin
      case (c.effect)
        0: cells[c.vrow][c.vbit] = ~cells[c.vrow][c.vbit];
        1: cells[c.vrow][c.vbit] = 1'b0;
        default: cells[c.vrow][c.vbit] = 1'b1;
      endcase
    end
  end
endfunction
