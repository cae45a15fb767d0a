// ============================================================================
// nk_buffer_model_pkg.sv : transaction model of the shared buffer
// ============================================================================

package nk_buffer_model_pkg;

  import nk_pkg::*;

  // ==========================================================================
  // Model constants
  // ==========================================================================

  // Cycles within which a release or a free reaches the buffer counters
  localparam longint SETTLE_CYCLES = 64;

  localparam int CELL_BITS = 512;

  // ==========================================================================
  // One frame as sent by an ingress port
  // ==========================================================================

  // The linter does not follow class members used through handles, and
  // the classes belong with the model in this package file
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  class nk_bm_frame;
    int                             id;
    int                             port;
    int                             ncells;
    nk_frame_info_t                 info;
    bit                             err;
    logic           [CELL_BITS-1:0] data        [];
    bit                             alive;
    int                             kept;
    longint                         eof_edge;
    int                             head;
    logic           [NUM_PORTS-1:0] accept;
    logic           [NUM_PORTS-1:0] released;
    int                             refs;
    int                             inject_kind;
    int                             inject_word;

    function new(int frame_id, int in_port, int frame_cells);
      this.id          = frame_id;
      this.port        = in_port;
      this.ncells      = frame_cells;
      this.data        = new[frame_cells];
      this.alive       = 1'b1;
      this.kept        = 0;
      this.head        = -1;
      this.accept      = '0;
      this.released    = '0;
      this.refs        = 0;
      this.inject_kind = 0;
      this.inject_word = 0;
    endfunction
  endclass

  // ==========================================================================
  // Buffer model
  // ==========================================================================

  class nk_buffer_model;

    int         num_cells;
    int         quota            [NUM_QCLASSES];
    int         limit            [   NUM_PORTS] [NUM_QCLASSES];

    // Bounds on what the buffer counts: low applies a free when it is
    // triggered, high only once SETTLE_CYCLES have passed.
    int         used_lo          [NUM_QCLASSES];
    int         used_hi          [NUM_QCLASSES];
    int         backlog_lo       [   NUM_PORTS] [NUM_QCLASSES];
    int         backlog_hi       [   NUM_PORTS] [NUM_QCLASSES];

    longint     settle_edge      [           $];
    int         settle_port      [           $];
    int         settle_class     [           $];
    int         settle_cells     [           $];

    nk_bm_frame ends             [           $];
    nk_bm_frame live[int];

    int         fault_code       [           $];
    int         fault_port       [           $];
    longint     fault_edge       [           $];

    int         passed;
    int         failed;
    int         verbose_failures;

    function new(int cells);
      this.num_cells        = cells;
      this.passed           = 0;
      this.failed           = 0;
      this.verbose_failures = 40;
      reset();
    endfunction

    // ------------------------------------------------------------------------
    // Bookkeeping
    // ------------------------------------------------------------------------

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= verbose_failures) begin
          $display("FAIL: %s", what);
        end
      end
    endfunction

    function void reset();
      foreach (used_lo[q]) begin
        used_lo[q] = 0;
        used_hi[q] = 0;
      end
      foreach (backlog_lo[p, q]) begin
        backlog_lo[p][q] = 0;
        backlog_hi[p][q] = 0;
      end
      settle_edge.delete();
      settle_port.delete();
      settle_class.delete();
      settle_cells.delete();
      ends.delete();
      live.delete();
      fault_code.delete();
      fault_port.delete();
      fault_edge.delete();
    endfunction

    static function int qclass(nk_class_e cls);
      if (cls == CLASS_RC) return 1;
      if (cls == CLASS_BE) return 2;
      return 0;
    endfunction

    // Port -1 marks a class count, any other a port backlog
    function void settle_later(longint now, int port, int q, int cells);
      settle_edge.push_back(now + SETTLE_CYCLES);
      settle_port.push_back(port);
      settle_class.push_back(q);
      settle_cells.push_back(cells);
    endfunction

    function void settle(longint now);
      while (settle_edge.size() > 0 && settle_edge[0] <= now) begin
        if (settle_port[0] < 0) begin
          used_hi[settle_class[0]] -= settle_cells[0];
        end else begin
          backlog_hi[settle_port[0]][settle_class[0]] -= settle_cells[0];
        end
        void'(settle_edge.pop_front());
        void'(settle_port.pop_front());
        void'(settle_class.pop_front());
        void'(settle_cells.pop_front());
      end
    endfunction

    function void free_cells(longint now, int q, int cells);
      used_lo[q] -= cells;
      settle_later(now, -1, q, cells);
    endfunction

    function void expect_fault(longint now, nk_fault_e code, int port);
      fault_code.push_back(int'(code));
      fault_port.push_back(port);
      fault_edge.push_back(now);
    endfunction

    function void fault_seen(nk_fault_t fault);
      int found = -1;
      foreach (fault_code[i]) begin
        if (found < 0 && fault_code[i] == int'(fault.code) && fault_port[i] == int'(fault.port)) begin
          found = i;
        end
      end
      check(found >= 0, $sformatf(
            "fault code %0h port %0d VL %0d was not expected", fault.code, fault.port, fault.vl));
      if (found >= 0) begin
        fault_code.delete(found);
        fault_port.delete(found);
        fault_edge.delete(found);
      end
    endfunction

    function void faults_settled(longint now, longint age);
      foreach (fault_edge[i]) begin
        check(now - fault_edge[i] <= age, $sformatf(
              "fault code %0h port %0d expected at now %0d never came",
              fault_code[i],
              fault_port[i],
              fault_edge[i]
              ));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Cell outcome, known from the quota drop event
    // ------------------------------------------------------------------------

    function void cell_taken(longint now, nk_bm_frame f, int index, bit quota_drop);
      int q = qclass(f.info.cls);
      bit last = (index == f.ncells - 1);
      if (!f.alive) begin
        check(!quota_drop, $sformatf("frame %0d: quota drop on a discarded cell", f.id));
      end else if (last && f.err) begin
        check(!quota_drop, $sformatf("frame %0d: quota drop on a MAC error end", f.id));
        f.alive = 1'b0;
        if (f.kept > 0) free_cells(now, q, f.kept);
      end else if (quota_drop) begin
        check(used_hi[q] >= quota[q], $sformatf(
              "frame %0d cell %0d: dropped with class %0d at %0d..%0d of %0d",
              f.id,
              index,
              q,
              used_lo[q],
              used_hi[q],
              quota[q]
              ));
        f.alive = 1'b0;
        if (f.kept > 0) free_cells(now, q, f.kept);
        if (q == 0) expect_fault(now, FAULT_QUOTA_TT, f.port);
        if (q == 1) expect_fault(now, FAULT_QUOTA_RC, f.port);
      end else begin
        check(used_lo[q] < quota[q], $sformatf(
              "frame %0d cell %0d: taken with class %0d at %0d..%0d of %0d",
              f.id,
              index,
              q,
              used_lo[q],
              used_hi[q],
              quota[q]
              ));
        used_lo[q]++;
        used_hi[q]++;
        f.kept++;
        if (last) begin
          ends.push_back(f);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Commit: one enqueue, or a frame that no port took
    // ------------------------------------------------------------------------

    // Returns the frame, or null when no frame was waiting
    function nk_bm_frame commit(longint now, bit enq_valid, nk_enq_t enq, int no_dest_port,
                                nk_cnt_ev_t ev[NUM_PORTS], logic [NUM_PORTS-1:0] link_any_down,
                                logic [NUM_PORTS-1:0] link_any_up,
                                logic [NUM_PORTS-1:0] tt_any_down, logic [NUM_PORTS-1:0] tt_any_up);
      nk_bm_frame                 f;
      int                         q;
      logic       [NUM_PORTS-1:0] accept;
      check(ends.size() > 0, "commit with no frame ended");
      if (ends.size() == 0) return null;
      f      = ends.pop_front();
      q      = qclass(f.info.cls);
      accept = enq_valid ? enq.mask : '0;

      if (enq_valid) begin
        check(
            enq.cls == f.info.cls && enq.queue == f.info.queue && enq.vl == f.info.vl &&
              enq.len == f.info.len && enq.in_port == f.info.in_port &&
              enq.tt_limit == f.info.tt_limit,
            $sformatf("frame %0d: enqueue fields differ", f.id));
        check(!live.exists(int'(enq.head)), $sformatf(
              "frame %0d: head %0d already belongs to a live frame", f.id, enq.head));
        check(accept != '0, $sformatf("frame %0d: enqueue with an empty mask", f.id));
      end else begin
        check(no_dest_port == int'(f.info.in_port), $sformatf(
              "frame %0d: no-destination count at port %0d, not %0d",
              f.id,
              no_dest_port,
              f.info.in_port
              ));
      end
      check((accept & ~f.info.mask) == '0, $sformatf(
            "frame %0d: enqueue mask %b outside %b", f.id, accept, f.info.mask));

      for (int p = 0; p < NUM_PORTS; p++) begin
        // TT dispatch stops only on network ports
        bit tt = (f.info.cls == CLASS_TT) && (p != HOST_PORT);
        bit room_sure = (backlog_hi[p][q] + f.ncells <= limit[p][q]);
        bit room_maybe = (backlog_lo[p][q] + f.ncells <= limit[p][q]);
        bit ok_link = !link_any_down[p];
        bit ok_tt = !tt || !tt_any_down[p];
        int reasons    = int'(ev[p][CNT_DROP_LINK]) + int'(ev[p][CNT_DROP_TT_STOP]) +
                         int'(ev[p][CNT_DROP_BACKLOG]);
        if (!f.info.mask[p]) begin
          check(reasons == 0, $sformatf(
                "frame %0d: drop counted at port %0d outside the mask", f.id, p));
        end else if (accept[p]) begin
          check(reasons == 0 && link_any_up[p] && (!tt || tt_any_up[p]) && room_maybe, $sformatf(
                "frame %0d: port %0d took it (backlog %0d..%0d + %0d, limit %0d)",
                f.id,
                p,
                backlog_lo[p][q],
                backlog_hi[p][q],
                f.ncells,
                limit[p][q]
                ));
        end else begin
          check(reasons == 1, $sformatf(
                "frame %0d: port %0d pruned with %0d reasons", f.id, p, reasons));
          check(!(ok_link && ok_tt && room_sure), $sformatf(
                "frame %0d: port %0d pruned with room (backlog %0d..%0d + %0d, limit %0d)",
                f.id,
                p,
                backlog_lo[p][q],
                backlog_hi[p][q],
                f.ncells,
                limit[p][q]
                ));
          if (ev[p][CNT_DROP_LINK]) begin
            check(link_any_down[p], $sformatf(
                  "frame %0d: link drop at port %0d with link up", f.id, p));
          end
          if (ev[p][CNT_DROP_TT_STOP]) begin
            check(tt && link_any_up[p] && tt_any_down[p], $sformatf(
                  "frame %0d: TT stop drop at port %0d", f.id, p));
          end
          if (ev[p][CNT_DROP_BACKLOG]) begin
            check(
                link_any_up[p] && (!tt || tt_any_up[p]) &&
                  (backlog_hi[p][q] + f.ncells > limit[p][q]),
                $sformatf(
                "frame %0d: backlog drop at port %0d (%0d..%0d + %0d, limit %0d)",
                f.id,
                p,
                backlog_lo[p][q],
                backlog_hi[p][q],
                f.ncells,
                limit[p][q]
                ));
          end
        end
      end

      f.accept = accept;
      f.refs   = $countones(accept);
      if (accept == '0) begin
        free_cells(now, q, f.kept);
      end else begin
        f.head = int'(enq.head);
        live[f.head] = f;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (accept[p]) begin
            backlog_lo[p][q] += f.ncells;
            backlog_hi[p][q] += f.ncells;
          end
        end
      end
      return f;
    endfunction

    // ------------------------------------------------------------------------
    // Release by one port
    // ------------------------------------------------------------------------

    function void release_frame(longint now, int port, int head);
      nk_bm_frame f;
      int         q;
      check(live.exists(head), $sformatf("port %0d released head %0d that is not live", port, head
            ));
      if (!live.exists(head)) return;
      f = live[head];
      q = qclass(f.info.cls);
      check(f.accept[port] && !f.released[port], $sformatf(
            "frame %0d: port %0d release not owed", f.id, port));
      f.released[port] = 1'b1;
      backlog_lo[port][q] -= f.ncells;
      settle_later(now, port, q, f.ncells);
      f.refs--;
      if (f.refs == 0) begin
        free_cells(now, q, f.kept);
        live.delete(head);
      end
    endfunction

  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
