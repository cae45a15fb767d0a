// ============================================================================
// nk_tb_mutant_tests.svh : directed tests for faults the others miss
// ============================================================================

  // ==========================================================================
  // Schedule table read-back
  // ==========================================================================

  // Entries are written to both banks of every port while the schedules are
  // stopped, then read back word by word in another order. The first and the
  // last index of a bank are among them, and every field holds a value that
  // differs from its neighbours, so a read of the wrong port, bank or entry
  // shows.
  class sched_readback_test extends sched_bench;

    typedef struct {
      int          port;
      int          bank;
      int          index;
      logic [31:0] offset;
      logic [31:0] length;
      logic [11:0] vl;
      bit          sync;
    } entry_t;

    static function logic [31:0] word_of(entry_t entry, int word);
      case (word)
        0:       return entry.offset;
        1:       return entry.length;
        2:       return {15'd0, entry.sync, 4'd0, entry.vl};
        default: return 32'd0;
      endcase
    endfunction

    static task run();
      entry_t entries[$];
      int     order[$];
      int     shuffled[$];
      int     indexes[4];

      start_sched();

      // Write
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int b = 0; b < 2; b++) begin
          indexes = '{0, 1, $urandom_range(2, SCHED_BANK_ENTRIES - 2), SCHED_BANK_ENTRIES - 1};
          foreach (indexes[i]) begin
            entry_t entry;
            entry.port   = p;
            entry.bank   = b;
            entry.index  = indexes[i];
            entry.offset = {$urandom_range(1, 'hFFFF), 4'(p), 4'(b), 8'(i)};
            entry.length = {8'(i), 4'(b), 4'(p), 16'($urandom_range(1, 'hFFFF))};
            entry.vl     = 12'($urandom_range(1, 'hFFF));
            entry.sync   = 1'($urandom_range(0, 1));
            write_entry(p, b, entry.index, longint'(entry.offset), longint'(entry.length),
                        int'(entry.vl), entry.sync);
            entries.push_back(entry);
          end
        end
      end

      // Read back, newest first, then each entry again in random order
      for (int e = entries.size() - 1; e >= 0; e--) order.push_back(e);
      for (int e = 0; e < entries.size(); e++) shuffled.push_back(e);
      shuffled.shuffle();
      order = {order, shuffled};
      foreach (order[k]) begin
        entry_t entry = entries[order[k]];
        for (int w = 0; w < 4; w++) begin
          expect_reg(entry_addr(entry.port, entry.bank, entry.index, w), word_of(entry, w),
                     32'hFFFF_FFFF, $sformatf("port %0d bank %0d entry %0d word %0d", entry.port,
                                              entry.bank, entry.index, w));
        end
      end
    endtask

  endclass

  task automatic run_mutant_test(string name, output bit found);
    found = 1;
    case (name)
      "sched_readback": sched_readback_test::run();
      default:          found = 0;
    endcase
  endtask
