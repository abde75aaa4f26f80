// Commands and draws sent to the block and not yet seen to complete. A
// command counts as done only once a FENCE read or a tile taken proves it, so
// the record errs toward work still pending.
class cz_work_record;
  typedef struct {
    opcode_e   opcode;
    bit [31:0] argument;  // draw id of DRAW_BEGIN, fence value of FLUSH
  } command_t;

  command_t pending[$];  // whole commands, oldest first
  bit [31:0] partial[$];  // words of the command being pushed
  int unsigned draws_begun[256];  // DRAW_BEGIN pushed, end-of-draw beat not taken
  bit draw_running[256];  // a beat of the draw taken, so its DRAW_BEGIN has executed
  local bit [31:0] last_fence;  // FENCE value already accounted for

  function new();
    reset();
  endfunction

  // A reset empties the FIFO, frees every context and clears FENCE
  function void reset();
    pending.delete();
    partial.delete();
    foreach (draws_begun[id]) draws_begun[id] = 0;
    foreach (draw_running[id]) draw_running[id] = 1'b0;
    last_fence = '0;
  endfunction

  // ===========================================================================
  // EVENTS
  // ===========================================================================
  // Commands are framed as the block frames them, so an unknown opcode is a
  // one-word command
  function void push(bit [31:0] word);
    command_t command;
    int unsigned length;
    partial.push_back(word);
    length = cz_model_pkg::cz_ref_model::command_length(partial[0][31:24]);
    if (length != 0 && partial.size() < length) return;
    command.opcode   = opcode_e'(partial[0][31:24]);
    command.argument = '0;
    if (command.opcode == OP_DRAW_BEGIN) begin
      command.argument = 32'(partial[0][7:0]);
      draws_begun[partial[0][7:0]]++;
    end
    if (command.opcode == OP_FLUSH) command.argument = partial[1];
    pending.push_back(command);
    partial.delete();
  endfunction

  // A FLUSH whose value FENCE shows has completed, and every command before it.
  // The value of the last FLUSH already known done proves nothing new, because
  // FENCE may still hold it, so it is skipped.
  function void fence_read(bit [31:0] value);
    if (value == last_fence) return;
    foreach (pending[i]) begin
      if (pending[i].opcode != OP_FLUSH || pending[i].argument != value) continue;
      retire(i);
      return;
    end
  endfunction

  // The block takes a beat of a draw only after its DRAW_BEGIN has executed,
  // and a whole-surface command completes before the next command executes
  function void tile_taken(tile_t tile);
    foreach (pending[i]) begin
      if (pending[i].opcode != OP_DRAW_BEGIN || pending[i].argument != 32'(tile.draw_id)) continue;
      retire(i);
      break;
    end
    if (!tile.end_of_draw) begin
      draw_running[tile.draw_id] = 1'b1;
      return;
    end
    draw_running[tile.draw_id] = 1'b0;
    if (draws_begun[tile.draw_id] != 0) draws_begun[tile.draw_id]--;
  endfunction

  local function void retire(int unsigned last);
    command_t command;
    repeat (last + 1) begin
      command = pending.pop_front();
      if (command.opcode == OP_FLUSH) last_fence = command.argument;
    end
  endfunction

  // ===========================================================================
  // STATE
  // ===========================================================================
  function bit queued();
    return pending.size() != 0 || partial.size() != 0;
  endfunction

  // Any DRAW_BEGIN whose end-of-draw beat the block has not taken
  function bit draw_begun();
    foreach (draws_begun[id]) if (draws_begun[id] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // A draw known to be open in the block
  function bit draw_open();
    foreach (draw_running[id]) if (draw_running[id]) return 1'b1;
    return 1'b0;
  endfunction

  function bit command_pending(opcode_e opcode);
    foreach (pending[i]) if (pending[i].opcode == opcode) return 1'b1;
    return 1'b0;
  endfunction
endclass
