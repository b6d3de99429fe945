package ldr_t2_model_pkg;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;

  typedef logic [NumChannels-1:0][ShareW-1:0] shares_t;

  typedef enum int {
    SrcProc,
    SrcScrub,
    SrcRebuild
  } push_source_e;

  typedef enum int {
    PushTaken,
    PushRefused,
    PushDropped,  // write-back behind a newer push, strobes low
    PushLost  // write-back refused or too old
  } push_result_e;

  typedef struct {
    int slot;
    shares_t shares;
  } push_t;

  typedef struct {
    bit writeback;
    int last_word;
    int last_slot;
    bit closed;
    int close_slot;
  } request_t;

  // Where the expected share of a beat came from
  typedef enum int {
    FromFill,
    FromDram,  // a push that left the buffer before the lookup
    FromBuffer,  // found in the buffer at the lookup
    FromSnoop  // pushed from the lookup to the cut
  } share_origin_e;

  // The package is named for its file, the class for what it models.
  /* verilator lint_off DECLFILENAME */
  class ldr_t2_model;
    int leave_slots;
    push_t history[][$];
    request_t requests[$];

    int taken;
    int refused;
    int dropped;
    int lost[2];  // scrub, rebuild

    function new(int word_count, int leave);
      leave_slots = int'(leave);
      history = new[word_count];
      reset();
    endfunction

    // Core reset of every channel, then the zero fill.
    function void reset();
      foreach (history[w]) history[w].delete();
      requests.delete();
      taken = 0;
      refused = 0;
      dropped = 0;
      lost = '{0, 0};
    endfunction

    // BUFFER REQUESTS
    // A request closes with its last push and leaves leave_slots later, so its room is
    // taken again from the slot after that.
    function void advance(int slot);
      for (int i = requests.size() - 1; i >= 0; i--) begin
        if (!requests[i].closed && requests[i].last_slot < slot - 1) begin
          requests[i].closed = 1'b1;
          requests[i].close_slot = requests[i].last_slot;
        end
        if (requests[i].closed && requests[i].close_slot + leave_slots < slot) requests.delete(i);
      end
    endfunction

    function int joins(int slot, int word, bit writeback);
      foreach (requests[i]) begin
        if (!requests[i].closed && requests[i].writeback == writeback &&
            requests[i].last_slot == slot - 1 && word == requests[i].last_word + 1 &&
            (word / MgrBlockWords) == (requests[i].last_word / MgrBlockWords)) begin
          return i;
        end
      end
      return -1;
    endfunction

    function int level(bit writeback);
      int n;
      n = 0;
      foreach (requests[i]) if (requests[i].writeback == writeback) n++;
      return n;
    endfunction

    function bit room(int slot, int word, bit writeback);
      advance(slot);
      if (joins(slot, word, writeback) >= 0) return 1'b1;
      return level(writeback) < (writeback ? PwbReservedRequests : PwbProcRequests);
    endfunction

    function void enter(int slot, int word, bit writeback);
      int i;
      request_t r;
      i = joins(slot, word, writeback);
      if (i >= 0) begin
        requests[i].last_word = word;
        requests[i].last_slot = slot;
      end else begin
        r.writeback = writeback;
        r.last_word = word;
        r.last_slot = slot;
        r.closed = 1'b0;
        r.close_slot = 0;
        requests.push_back(r);
        i = requests.size() - 1;
      end
      if (word % MgrBlockWords == MgrBlockWords - 1) begin
        requests[i].closed = 1'b1;
        requests[i].close_slot = slot;
      end
    endfunction

    // PUSHES
    function bit proc_ready(int slot, int word);
      return room(slot, word, 1'b0);
    endfunction

    function push_result_e push(int slot, int word, shares_t shares, push_source_e source,
                                int lookup);
      push_t p;
      bit writeback;
      writeback = source != SrcProc;
      if (!room(slot, word, writeback)) begin
        if (writeback) begin
          lost[source-SrcScrub]++;
          return PushLost;
        end
        refused++;
        return PushRefused;
      end
      if (writeback && slot - lookup >= leave_slots) begin
        lost[source-SrcScrub]++;
        return PushLost;
      end
      enter(slot, word, writeback);
      if (writeback && newest_slot(word) >= lookup) begin
        dropped++;
        return PushDropped;
      end
      p.slot = slot;
      p.shares = shares;
      history[word].push_back(p);
      if (history[word].size() > 64) void'(history[word].pop_front());
      taken++;
      return PushTaken;
    endfunction

    function int newest_slot(int word);
      if (history[word].size() == 0) return -1;
      return history[word][$].slot;
    endfunction

    // LANDING
    // The share of a beat launched in slot n is the word as the pushes up to n - 3 left it.
    function shares_t share_at(int word, int cut);
      for (int i = history[word].size() - 1; i >= 0; i--) begin
        if (history[word][i].slot <= cut) return history[word][i].shares;
      end
      return '0;
    endfunction

    function share_origin_e origin(int word, int lookup, int cut);
      for (int i = history[word].size() - 1; i >= 0; i--) begin
        if (history[word][i].slot <= cut) begin
          if (history[word][i].slot >= lookup) return FromSnoop;
          if (history[word][i].slot + leave_slots >= lookup) return FromBuffer;
          return FromDram;
        end
      end
      return FromFill;
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
