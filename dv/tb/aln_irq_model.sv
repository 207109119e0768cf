// Interrupt controller model: predicts each core's level from its completion queue in memory
package aln_irq_pkg;
  import aln_pkg::*;
  import aln_tb_pkg::*;

  // Known state of a tile's error interrupt, as the test last established it
  typedef enum int {
    ERR_IRQ_LOW,
    ERR_IRQ_HIGH,
    ERR_IRQ_UNKNOWN
  } aln_err_irq_e;

  // One tile's eight levels. The model finds new entries by their phase bit, so it sees an entry
  // as soon as memory holds it, which is never later than the engine advances CQ_TAIL. A level
  // that the prediction allows may therefore lag it by the entry write's response, and by the
  // head write, which is what the lag tolerance covers. A level that the prediction forbids is an
  // error at once.
  class aln_irq_model;
    virtual aln_core_if vif;
    int tile;
    int lag = 128;

    bit checked[LocalCores];
    aln_gaddr_t base[LocalCores];
    int size_log2[LocalCores];
    int count[LocalCores];
    int timeout[LocalCores];
    int head[LocalCores];
    int seen_tail[LocalCores];
    longint unsigned arrival[LocalCores][int];
    logic [LocalCores-1:0] err_cores;
    aln_err_irq_e err_state;

    // Edges and the cycles they were seen at
    int rises[LocalCores];
    int falls[LocalCores];
    longint unsigned last_rise[LocalCores];
    longint unsigned last_fall[LocalCores];
    longint unsigned due_since[LocalCores];
    bit due_last[LocalCores];
    bit level_last[LocalCores];
    bit head_writing[LocalCores];
    int violations;

    function new(virtual aln_core_if core_vif, int tile_index);
      vif = core_vif;
      tile = tile_index;
      err_cores = '0;
      err_state = ERR_IRQ_LOW;
      violations = 0;
      foreach (checked[c]) begin
        checked[c] = 1'b0;
        head[c] = 0;
        seen_tail[c] = 0;
        rises[c] = 0;
        falls[c] = 0;
        last_rise[c] = 0;
        last_fall[c] = 0;
        due_since[c] = 0;
        due_last[c] = 1'b0;
        level_last[c] = 1'b0;
        head_writing[c] = 1'b0;
      end
    endfunction

    // Queue settings as written to CQ_BASE and CQ_CFG, with head and tail at zero
    function void configure(int core, aln_gaddr_t queue_base, int log2, int coalesce_count,
                            int coalesce_timeout);
      base[core] = queue_base;
      size_log2[core] = log2;
      count[core] = coalesce_count;
      timeout[core] = coalesce_timeout;
      head[core] = 0;
      seen_tail[core] = 0;
      arrival[core].delete();
      checked[core] = 1'b1;
    endfunction

    function aln_gaddr_t slot_addr(int core, int index);
      return base[core] + aln_gaddr_t'((index % (1 << size_log2[core])) * 16);
    endfunction

    function bit phase_of(int core, int index);
      return ((index >> size_log2[core]) % 2) == 0;
    endfunction

    function aln_cq_entry_t entry(int core, int index);
      return aln_cq_entry_t'({mem_read64(slot_addr(core, index) + 8),
                              mem_read64(slot_addr(core, index))});
    endfunction

    // A slot that the engine skipped after a failed write, counted at the time the test saw it
    function void skip_slot(int core);
      arrival[core][seen_tail[core]] = g_cycle;
      seen_tail[core]++;
    endfunction

    // A head write in flight may lower the level before the model knows the new head, and the
    // entries behind it are due again only once their own writes have been answered.
    function void head_write_started(int core);
      head_writing[core] = 1'b1;
    endfunction

    function void set_head(int core, int value);
      head[core] = value;
      head_writing[core] = 1'b0;
      due_since[core] = g_cycle;
    endfunction

    function int pending(int core);
      return seen_tail[core] - head[core];
    endfunction

    // Level that the queue alone calls for
    function bit queue_due(int core);
      int needed;
      if (pending(core) <= 0) return 1'b0;
      needed = (count[core] < 1) ? 1 : count[core];
      if (pending(core) >= needed) return 1'b1;
      return g_cycle - arrival[core][head[core]] >= longint'(timeout[core]);
    endfunction

    function void complain(string text);
      violations++;
      tb_error($sformatf("irq model tile %0d, cycle %0d: %s", tile, g_cycle, text));
    endfunction

    task automatic monitor();
      forever begin
        @(posedge vif.clk_i);
        if (!vif.rst_ni) continue;
        for (int c = 0; c < LocalCores; c++) begin
          bit due;
          bit level;
          bit error_free;

          // New entries in memory
          while (checked[c] && seen_tail[c] - head[c] < (1 << size_log2[c])
                 && entry(c, seen_tail[c]).phase == phase_of(c, seen_tail[c])) begin
            arrival[c][seen_tail[c]] = g_cycle;
            seen_tail[c]++;
          end

          // Edges
          level = vif.irq[c];
          if (level && !level_last[c]) begin
            rises[c]++;
            last_rise[c] = g_cycle;
          end
          if (!level && level_last[c]) begin
            falls[c]++;
            last_fall[c] = g_cycle;
          end
          level_last[c] = level;
          if (!checked[c]) continue;

          // The error interrupt decides alone where it is known high or not yet known
          error_free = !err_cores[c] || err_state == ERR_IRQ_LOW;
          if (err_cores[c] && err_state == ERR_IRQ_HIGH) due = 1'b1;
          else due = queue_due(c);
          if (due && !due_last[c]) due_since[c] = g_cycle;
          due_last[c] = due;
          if (!error_free && err_state == ERR_IRQ_UNKNOWN) continue;
          if (level && !due) begin
            complain($sformatf("core %0d level high with %0d pending (head %0d), count %0d", c,
                               pending(c), head[c], count[c]));
          end
          if (!level && due && !head_writing[c] && g_cycle - due_since[c] > longint'(lag)) begin
            complain($sformatf("core %0d level low %0d cycles after it was due (%0d pending)", c,
                               g_cycle - due_since[c], pending(c)));
            due_since[c] = g_cycle;
          end
        end
      end
    endtask

    task automatic start();
      fork
        monitor();
      join_none
    endtask
  endclass

endpackage
