// Register-file upsets for the top-level testbench

// The bookkeeping is shared by every bound upset module and the tests, and it
// is written with blocking assignments from their clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package yd_upset_pkg;
  import yd_pkg::*;

  localparam int unsigned UpsetWordW = 128;
  localparam int unsigned UpsetFiles = 42;

  typedef logic [UpsetWordW-1:0] yd_upset_word_t;

  // One register file: its table, and its copy, way, bank or slot number
  typedef struct {
    string         path;
    yd_par_table_e table_id;
    int unsigned   part;
    int unsigned   depth;
    int unsigned   width;
    int unsigned   entry_width;
    int unsigned   stored_width;
    int unsigned   groups_per_entry;
    bit            listed;
  } yd_upset_file_t;

  // One flipped bit and the word as it was left
  typedef struct {
    longint         cycle;
    int unsigned    file;
    yd_par_table_e  table_id;
    int unsigned    part;
    int unsigned    address;
    int unsigned    bit_index;
    int unsigned    entry;
    yd_upset_word_t word;
    bit             reported;
    longint         report_cycle;
    longint         close_cycle;
  } yd_upset_t;

  typedef enum int unsigned {
    UPSET_IDLE,
    UPSET_ASKED,
    UPSET_CHOSEN,
    UPSET_DECLINED
  } yd_upset_state_e;

  yd_upset_file_t files[$];
  yd_upset_t struck[$];
  int unsigned open_at[int unsigned];
  longint last_access[int unsigned];

  // Cycles without an access before a word may be flipped
  localparam longint QuietCycles = 8;

  // Request to one file, answered at the next falling edge, and totals
  /* verilator lint_off PROCASSINIT */
  yd_upset_state_e state = UPSET_IDLE;
  int unsigned rewritten = 0;
  int unsigned declined = 0;
  /* verilator lint_on PROCASSINIT */
  int unsigned ask_file;
  int unsigned ask_draw;
  int unsigned ask_bit_draw;
  int unsigned chosen_address;
  int unsigned chosen_bit;

  function automatic int unsigned group_key(yd_par_table_e table_id, int unsigned address);
    return 32'(table_id) * 256 + address;
  endfunction

  // Called once by each bound module; returns its file number. The test
  // names the file's table and part from its own list of instances.
  function automatic int unsigned register_file(string path, int unsigned depth, int unsigned width,
                                                int unsigned entry_width,
                                                int unsigned stored_width);
    yd_upset_file_t file;
    if (stored_width > UpsetWordW) $fatal(1, "upset: %s stores %0d bits", path, stored_width);
    file.path = path;
    file.table_id = YD_PAR_QUEUE_RELEASE;
    file.part = 0;
    file.listed = 1'b0;
    file.depth = depth;
    file.width = width;
    file.entry_width = entry_width;
    file.stored_width = stored_width;
    file.groups_per_entry = (entry_width + 63) / 64;
    files.push_back(file);
    return files.size() - 1;
  endfunction

  // Name the table and part of the file at a path; returns its file number or -1
  function automatic int list_file(string path, yd_par_table_e table_id, int unsigned part);
    foreach (files[f]) begin
      if (files[f].path == path) begin
        files[f].table_id = table_id;
        files[f].part = part;
        files[f].listed = 1'b1;
        return f;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned files_of(yd_par_table_e table_id);
    int unsigned count;
    count = 0;
    foreach (files[f]) if (files[f].table_id == table_id) count++;
    return count;
  endfunction

  // The entry of a word that holds a stored bit, data or parity
  function automatic int unsigned entry_of(int unsigned file, int unsigned bit_index);
    if (bit_index < files[file].width) return bit_index / files[file].entry_width;
    return (bit_index - files[file].width) / files[file].groups_per_entry;
  endfunction

  // A word may be flipped while no other flip of its table and address is open
  function automatic bit is_open(yd_par_table_e table_id, int unsigned address);
    return open_at.exists(group_key(table_id, address));
  endfunction

  function automatic void note_access(int unsigned file, int unsigned address, longint cycle);
    last_access[file*256+address] = cycle;
  endfunction

  // No file of the table read or wrote the address in the last QuietCycles edges
  function automatic bit quiet(yd_par_table_e table_id, int unsigned address, longint cycle);
    foreach (files[f]) begin
      int unsigned key;
      key = f * 256 + address;
      if (files[f].table_id != table_id || !files[f].listed || !last_access.exists(key)) continue;
      if (last_access[key] + QuietCycles >= cycle) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void add(yd_upset_t upset);
    open_at[group_key(upset.table_id, upset.address)] = struck.size();
    struck.push_back(upset);
  endfunction

  // A rewritten word no longer fails, so its address may be flipped again
  function automatic void close(int unsigned index, longint cycle);
    open_at.delete(group_key(struck[index].table_id, struck[index].address));
    struck[index].close_cycle = cycle;
    rewritten++;
  endfunction

  // The unreported flip that a parity report names, or -1. A flip closed by
  // a write in the cycle before the report still counts, because a queue
  // slot freed by a failing pick can take a push before the report.
  function automatic int find_flip(yd_par_table_e table_id, int unsigned address,
                                   longint report_cycle);
    for (int i = struck.size() - 1; i >= 0; i--) begin
      if (struck[i].table_id != table_id || struck[i].address != address) continue;
      if (struck[i].reported || struck[i].cycle >= report_cycle) continue;
      if (struck[i].close_cycle >= 0 && struck[i].close_cycle < report_cycle) continue;
      return i;
    end
    return -1;
  endfunction

  // A reset leaves every flipped word stale: it is no longer held and must not report
  function automatic void forget();
    open_at.delete();
    last_access.delete();
  endfunction

  function automatic int unsigned open_count();
    return open_at.num();
  endfunction

  // Post a request; the file takes it at the next falling edge of the clock
  function automatic void ask(int unsigned file, int unsigned draw, int unsigned bit_draw);
    ask_file = file;
    ask_draw = draw;
    ask_bit_draw = bit_draw;
    state = UPSET_ASKED;
  endfunction

endpackage

/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
