.. ==========================================================================
.. design_review.rst : plan review findings and their coverage
.. ==========================================================================

=========================
Nickeline-TTE Plan Review
=========================

1 Findings
==========

The plan was reviewed by working concrete cases through it, including
operations that meet on one state, full queues, errors and resets in
mid-operation, and by recomputing its budgets. Findings R1 to R14 came from
the first review, S1 to S6 from the second, and S7 to S12 from a later
review and the fixes that followed it. Each finding is listed in the table
below with its severity, the fix now in the design, and the test or run that
covers it. Every test and run named is a make target.

==== ============================================== ====== ======================================== ====================================
ID   Failing case                                   Sev.   Fix                                      Covered by
==== ============================================== ====== ======================================== ====================================
R1   With one transmit FIFO per port, a TT frame    high   Each port has an untimed and a timed     test-top-tt_sync_loss (staged frame
     staged for launch blocks every frame behind it        transmit FIFO. A staged timed frame is   launched after dispatch stops, a
     when synchronization is lost and the launch           always launched, clock steps wait until  short BE frame passing it),
     never comes. Sync frames stall too, and a             no timed frame is staged, and link down  test-top-step_staged (steps wait for
     short BE frame that would end before the              flushes both FIFOs.                      the launch) and test-top-tt_link_mc
     window cannot pass the staged frame.                                                           (link down while TT runs). Link down
                                                                                                    with a frame staged is reached only
                                                                                                    as cover point c_link_down_staged
                                                                                                    of coverage.
R2   A 9,216-byte BE frame admitted late in a cycle high   A swap takes effect only at a cycle      test-top-sched_swap_long_frame (swap
     against bank A is still on the wire when a            boundary at least the look-ahead plus    while a 9,216-byte BE frame is on
     swap makes bank B live with a window at offset        the port's longest frame wire time after the wire) and test-top-sched_swap
     0.                                                    the request.                             (first window at offset 0, request
                                                                                                    too close to the boundary)
R3   On a GMII port with sync windows every 20 us,  high   A head that can never fit the schedule   test-top-guard_never_fits and
     a 9,216-byte BE frame (73.9 us) never passes          is dropped and counted CNT_DROP_GUARD    test-top-rc_long_gap (heads longer
     the guard band and blocks its queue for good.         (rule refined by S1).                    than the usable part of the longest
     The backlog limit then drops traffic that is                                                   gap)
     not oversubscribed.
R4   A TT frame queued when dispatch stops is sent  high   Per-VL TT queue limit at commit, a head  test-top-tt_stale, test-top-tt_limit
     after resynchronization, and from then on             older than one cycle at its window is    and test-top-tt_sync_loss (queued
     every window sends the previous cycle's frame.        dropped and logged, and TT queues are    frames drained and later ones pruned
     A host posting two TT frames per cycle fills          drained when dispatch stops.             while dispatch is stopped)
     the TT quota.
R5   A host RX ring stopped by an AXI error keeps   high   Port 8 releases a class's frames while   test-top-host_ring_stop (ring
     receiving RC copies until the RC quota is             that ring is stopped or out of           stopped by an AXI error, and a
     full, and RC frames are then refused on every         descriptors. Every port has a backlog    starved ring, under RC with a small
     port.                                                 limit per class.                         quota and no loss elsewhere),
                                                                                                    test-nk_buffer and test-top-drops
                                                                                                    (backlog limits)
R6   A faulty master sends CS frames under two      high   One VL per master and one for the CP.    model (faulty master forging only on
     master indexes, or a CP with membership 0xFF,         The master index and allowed types come  its own VL), test-net-sync_frames
     and a cluster starts or reintegrates on that          from the VL, and a disagreeing payload   and test-net-faulty_alone
     one node.                                             is dropped.
R7   With a single sync VL, a relay switch receives high   Separate VLs per master and for the CP,  test-precision (three switches, and
     IN frames on two ports and the CP on a third,         each with its own expected ingress port  every sync frame that a switch sends
     so the expected-ingress check fails, or when          and mask in every switch. The ingress    matched to one it took on another
     exempted the CP loops back to the CM.                 port is always removed from the mask.    port) and test-net-sync_frames (a
                                                                                                    master's VL on another port)
R8   The permanence point omits the last hop's      high   Each node adds its ingress cable delay   test-precision (cables of 5 to 500
     cable, so clients on 5 ns and 500 ns links            to the transparent clock on reception.   ns, transparent clock of every
     settle 495 ns apart. Residence measured from          Every timestamp refers to the SFD, and   forwarded sync frame)
     first word out to SFD in leaves 7 byte times          the SFD out is the launch plus the fixed
     per hop (56 ns on GMII).                              latency plus the preamble.
R9   A BE frame whose only destination is over its  high   A frame that no port takes is freed at   test-nk_buffer (link down and
     backlog limit or down is committed with a             commit, and an assertion forbids a       backlog at commit, no commit with a
     reference count of zero, is never freed, and          commit with a count of zero.             count of zero) and test-top-drops
     the leak stops BE traffic.                                                                     (no destination)
R10  Seven ports release a flooded frame two cycles high   Every read-modify-write table is one     test-nk_buffer (flooded frames
     apart, each reads the stale count 7, and the          serialized pipeline that forwards        released by eight ports in adjacent
     frame leaks. Two new stations in one BE set           pending writes, and host commands and    cycles) and test-nk_lookup
     take the same way, or a learn overwrites a            aging use the same pipeline.             (test_learning, test_random)
     static entry written between its read and
     write.
R11  With an idle wire and 200 ns to a TT window, a high   An untimed frame is taken to start at    test-top-guard_start_delay
     220-byte BE frame is admitted from now, starts        the later of the wire-free instant and
     about 80 ns later after fetch and crossing,           now plus the specified worst delay from
     and runs 61 ns into the window.                       choice to first word.
R12  A 9,216-byte BE frame on GMII admitted with no medium The guard band adds a margin of W >> 10  test-dispatch (RC and BE over line
     slack runs 7 to 37 ns long in synchronized            (refined by S4).                         rate), test-dispatch-overload (BE at
     time because of the port oscillator, and                                                       150% or more),
     pushes the TT launch past its 8 ns target.                                                     test-top-guard_long_be and
                                                                                                    test-top-guard_margin
R13  An SFD timestamp error of up to one core cycle low    The compensation is centred and follows  test-top-window_edge,
     on one side lets a TT frame 1 ns after its            the rate of local time, so the error is  test-top-rx_ts_rate (RATE at +500
     window be stamped inside it.                          within +/-0.84 ns.                       and -500 ppm) and
                                                                                                    test-top-step_stamp (every stamp
                                                                                                    seen by the host within 0.84 ns of
                                                                                                    local time at the SFD)
R14  A BE request reads the 1R1W BE table twice, so low    One request every two cycles, against a  test-nk_lookup (test_random, with a
     the lookup cannot take a request every cycle.         worst sustained demand of 0.23 per       request offered in up to every
                                                           cycle.                                   cycle) and test-top-sustained (every
                                                                                                    port at line rate with 65- and
                                                                                                    69-byte frames)
S1   A long RC frame on a port whose schedule has   high   An untimed head is dropped only when its test-top-rc_long_gap
     one long gap is skipped through a whole cycle         wire time plus margin exceeds the
     and dropped, although it fits that gap. Under         longest gap of the active bank. An RC
     load, shorter heads can also take the gap from        head skipped through a whole cycle goes
     it every cycle.                                       first in the next gap that fits it.
S2   A switch steps its clock while a sync frame is high   Sync frames are also stamped with the    test-net-residence_step
     inside it. Residence time taken from local            monotonic count, and residence time is
     time is off by the step, and every node               computed from it.
     downstream applies a wrong correction.
S3   A clock step of minus 5 us moves the next RC   high   RC policing uses the monotonic count,    test-top-policing (backward and
     frame's local timestamp before its policing           and every step is added to the egress's  forward steps between RC frames),
     instant, so a conforming frame is dropped. The        wire-free instant.                       test-top-guard_step and
     egress's wire-free instant, kept in local                                                      test-top-step_load (steps of ns and
     time, is also off by the step and an untimed                                                   tens of us, both ways, on every port
     frame enters a window.                                                                         under load)
S4   The W >> 10 margin was sized for the 500 ppm   high   The margin covers the rate correction,   test-top-guard_margin (port clocks
     rate correction alone. With the port                  the largest slew and the port clock      at +/-100 ppm, RATE and slew at
     oscillator 100 ppm off and an unbounded slew,         tolerance (844 ppm in 977 ppm).          their limits, SLEW_LIMIT saturation)
     a maximum-length GMII frame runs into the next        SLEW_LIMIT saturates at the value used
     TT window.                                            (244 ppm).
S5   A swap moves a VL's window. With one window    high   Each VL holds one window per bank        test-top-window_swap
     per VL, frames sent for the new bank are              (win_offset0/1, win_width0/1), chosen by
     checked against the old window and dropped,           the bank active in the ingress port's
     because the VL table cannot change at the swap        cycle that contains the SFD timestamp.
     instant.
S6   An RC frame that ends with an FCS error has    medium Policing and learning updates wait for   test-top-policing (a frame with a
     already advanced its policing instant, so the         the frame's good end status, are applied bad FCS between two good ones) and
     next conforming frame is dropped. A frame with        before that port's next classification   test-top-learn (a station whose only
     a corrupt SA is learned before its bad end is         request, and are discarded for a bad     frame has a bad FCS floods)
     known.                                                frame.
S7   An RC head skipped through a whole schedule    high   Other heads that pass the guard band are test-top-rc_held (short RC and BE
     cycle is held for the next gap that fits it,          sent in the gaps too short for the held  frames in the short gaps while long
     and every other RC and BE head of its port            head, because each ends before the       RC frames are held) and
     waits behind it. The port then sends no               window that closes its gap. The held     test-top-rc_long_gap
     untimed frame for up to a cycle (1 s at most),        head keeps first place in the first gap
     and the long frame of test-top-rc_long_gap            that fits it (sections 6.1 and 6.4 of
     left only in every second long gap.                   the Interface Specification).
S8   D_START (100 ns) did not bound the delay from  medium D_START is the worst count, 190 ns on    test-top-dstart_load (every other
     a choice to the first word. With the eight            XGMII and 200 ns on GMII (section 6.4 of port fetching while ports 1 and 7
     other ports ahead of a frame in the buffer            the Interface Specification), and the    choose), test-top-guard_drr,
     read arbiter for its first two cells, the             guard band allows for it.                test-top-guard_margin and
     count gives 132 ns on XGMII and 141 ns on                                                      test-top-guard_start_delay
     GMII, and only the T_FIX margin kept the frame
     out of the next window.
S9   With every quota class at its quota and no     high   The cell writer takes a cell over its    test-nk_buffer (full phase of the
     cell free, the cell writer waited for a free          quota without a free cell and refuses    256-cell runs)
     cell before it checked the quota. Every port          it, and takes the error end of a frame,
     then stalled and counted receive overflows            which needs no cell, in the same way
     instead of quota drops until a release.               (section 5.1 of the Interface
                                                           Specification).
S10  The reference model predicted a quota drop     medium The model keeps the occupancy of each    test-top-random_mix-reduced
     only for a quota of zero. On a build with             quota class from the frames it admits    (NUM_CELLS 4,096)
     NUM_CELLS 4,096 test-top-random_mix failed on         and those seen leaving the pins, and
     every seed, although the chip sent every frame        predicts a drop when a frame would pass
     in order and counted the missing frames in            its quota. A frame is left to timing
     CNT_DROP_QUOTA.                                       only while the occupancy is within the
                                                           cells in flight, and CNT_DROP_QUOTA of
                                                           each port is checked against the
                                                           prediction.
S11  A forward step that passed the staging instant medium A TT window that starts less than L_STEP test-top-step_load,
     of a TT window but not its start left the             (400 ns) after local time just after the test-top-step_load-s15,
     window without a rule. The chip and the               step sends no frame and stays reserved,  test-top-step_load-s17 and
     reference model disagreed on whether the              and one that starts at L_STEP + 12 ns or test-top-step_load-s20
     window sends its frame, and test-top-step_load        later is staged as usual (sections 6.2
     failed on seeds 15 and 20.                            and 10.4 of the Interface
                                                           Specification). The egress examines a
                                                           head only while its window starts at
                                                           least L_STAGE (100 ns) ahead. The chip
                                                           and the reference model follow the rule.
S12  The testbench read a +SEED plusarg beside      low    +SEED is removed. The testbench reseeds  the targets on other seeds
     +verilator+seed and reseeded the shared random        from +verilator+seed, which every        (test-top-full_load-s2,
     stream from it. Every target passed both the          top-level target sets from TOP_SEED, and test-top-smoke-s11,
     same value, so a run given two different              prints the seed in its first log line.   test-top-step_load-s15 and the other
     values had stimulus from neither alone.                                                        targets ending in a seed)
==== ============================================== ====== ======================================== ====================================

2 Timed traffic and synchronization
===================================

The later changes to TT dispatch, clock steps, the untimed look-ahead and
the synchronization rules left the items below. They are not graded
findings. Each is listed with the case, the rule now in the design or the
reason it is still open, and the test that checks it. A test that fails is
listed among the known issues in the README.

==== ============================================== ================================================ ====================================
ID   Case                                           Fix or reason for none                           Checked by
==== ============================================== ================================================ ====================================
T1   The dispatch target of section 1.1 of the      TT heads are staged L_TT ahead into their own    test-dispatch (RC and BE over line
     Interface Specification must hold with every   transmit crossing, and the guard band counts     rate) and test-dispatch-overload (BE
     port receiving at full load and every egress   each untimed head's wire time with its rate      at 150% or more of every egress
     port offered RC and BE above its line rate     margin and reserves every window to its end plus port's line rate), each over at
     from two or more ports.                        T_FIX.                                           least 10,000 TT frames
T2   A clock step under load must not fire a window A forward step waits until every port's wire is  test-nk_sched, test-top-step_load,
     twice, miss one that section 10.4 of the       clear of its next window, untimed choices wait   test-top-guard_step,
     Interface Specification fires, or leave a      after a step until the schedule shows its next   test-top-step_staged,
     frame on the wire inside another class's TT    window, and no window is offered at or before    test-top-slew_dispatch and
     window. test-top-step_load found frames inside the latest local time reached before a forward   test-top-step_stamp (receive
     other classes' windows after backward steps.   step. Backward steps reach every schedule port,  stamps with a step near the SFD)
                                                    which keeps the windows already taken, and the
                                                    guard band keeps their reservations. A receive
                                                    stamp leaves out a step applied after its SFD.
T3   The egress chooses the next untimed frame      The choice comes no earlier than D_AHEAD before  test-top-lookahead (RC frames placed
     before the wire is free, so an RC frame that   the last byte of the frame ahead leaves, and an  before and after the wire-free
     reaches the head of its queue just before the  RC head present T_RC before it goes first        instant of 9,216-byte BE frames on
     wire-free instant may go behind the next BE    (section 6.1 of the Interface Specification).    XGMII port 1 and GMII port 7)
     frame.                                         D_AHEAD on GMII (3.7 us) is a bound from the
                                                    FIFO depths, not measured.
T4   A compression master that corrects its clock   In SYNC the compression master makes no          test-precision (mean rate of the
     toward the midpoint closes a second loop       correction, so its oscillator sets the network's nodes within +/-100 ppm of true
     through the masters, so a timing error common  time and rate, and the midpoint feeds only       time, no rate at its limit and the
     to their paths, such as the launch error of    SYNC_BIAS (section 9.3 of the Interface          drift of the mean local time, in
     every CP, makes the common rate of the network Specification). A constant error on a node's CP  every round) and
     walk.                                          path leaves that node at a fixed offset.         test-precision-short_cable (every
                                                                                                     CABLE_DELAY register 20 ns short),
                                                                                                     both outside make test; the bias run
                                                                                                     of test-nk_sync (the compression
                                                                                                     master never slews)
T5   With k of 1 and two masters, the compression   Only a full collection, which for the            test-net-k_short (k of 1 with two
     master reported itself synchronized from cycle compression master holds at least 2 x SYNC_K + 1 masters and k of 2 with four),
     6 in an earlier test-net-k_short run, although agreeing masters, counts toward SYNCED, and      outside make test, and the k,
     no collection could carry a fault-tolerant     SYNC_THRESH is kept at least 2 x SYNC_K + 1      thresh_k and short_collection runs
     midpoint.                                      (section 9.4 of the Interface Specification).    of test-nk_sync
T6   The testbench tasks that wait for one port's   Each wait compares the port's own clock bit with test-top-reset and
     clock edge woke on any port's clock and        its value at the last wake and returns only when test-top-reset-min (a frame started
     returned while that port's clock was at the    that bit changes to the level asked for.         in the first cycle after the receive
     level asked for, so a port reset could be                                                       reset of port 0, and the transmit
     released, and the first frame after it                                                          reset of port 2); every top-level
     presented, off the port's own edge.                                                             test resets its port domains through
                                                                                                     these tasks
T7   On the reduced builds a 1,500-byte RC frame    A head that passes the guard band while another  test-top-rc_long_gap and
     left in the long gap after the one that the    head holds first place is held back, not         test-top-rc_long_gap-min, which
     rule of section 6.1 of the Interface           skipped, so its count of skipped cycles restarts passed on the reduced builds in runs
     Specification made due, because short heads    and the skip age is cleared with it.             outside CI and pass on the full-size
     held behind it kept counting their skipped                                                      builds in CI
     cycle, became first as well and won the gap
     by round robin.
==== ============================================== ================================================ ====================================

3 Open budget
=============

One budget was found tight but not shown to fail. The low 48-bit half of the
time base adder is a one-cycle accumulation loop at 600 MHz. At the slow
corner, with ideal clocks and no placement, the adder has a slack of
+671.38 ps at 1.667 ns in nk_time alone (``make synth-unit UNIT=nk_time``)
and had +539.7 ps in the full-size design (``make synth``), which was run
before the carry of a step's low 16 ns bits was added. The layout of nk_time
(``make pnr UNIT=nk_time``) met every target on this release's RTL, with a
worst setup slack of +54.5 ps at the slow corner.
