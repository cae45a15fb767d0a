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
the first review and S1 to S6 from the second. Each finding is listed in the
table below with its severity, the fix now in the design, and the test or run
that covers it.

==== ============================================== ====== ======================================== ==============================
ID   Failing case                                   Sev.   Fix                                      Covered by
==== ============================================== ====== ======================================== ==============================
R1   With one transmit FIFO per port, a TT frame    high   Each port has an untimed and a timed     make test-top-tt_sync_loss and
     staged for launch blocks every frame behind it        transmit FIFO. A staged timed frame is   make test-top-step_staged
     when synchronization is lost and the launch           always launched, clock steps wait until
     never comes. Sync frames stall too, and a             no timed frame is staged, and link down
     short BE frame that would end before the              flushes both FIFOs.
     window cannot pass the staged frame.
R2   A 9,216-byte BE frame admitted late in a cycle high   A swap takes effect only at a cycle      make test-top-
     against bank A is still on the wire when a            boundary at least the look-ahead plus    sched_swap_long_frame
     swap makes bank B live with a window at offset        the port's longest frame wire time after
     0.                                                    the request.
R3   On a GMII port with sync windows every 20 us,  high   A head that can never fit the schedule   make test-top-guard_never_fits
     a 9,216-byte BE frame (73.9 us) never passes          is dropped and counted CNT_DROP_GUARD
     the guard band and blocks its queue for good.         (rule refined by S1).
     The backlog limit then drops traffic that is
     not oversubscribed.
R4   A TT frame queued when dispatch stops is sent  high   Per-VL TT queue limit at commit, a head  make test-top-tt_stale, test-
     after resynchronization, and from then on             older than one cycle at its window is    top-tt_limit and test-top-
     every window sends the previous cycle's frame.        dropped and logged, and TT queues are    tt_sync_loss (fail, see the
     A host posting two TT frames per cycle fills          drained when dispatch stops.             README)
     the TT quota.
R5   A host RX ring stopped by an AXI error keeps   high   Port 8 releases a class's frames while   make test-nk_buffer and make
     receiving RC copies until the RC quota is             that ring is stopped or out of           test-top-drops (backlog
     full, and RC frames are then refused on every         descriptors. Every port has a backlog    limits), make test-top-
     port.                                                 limit per class.                         host_ring_stop
R6   A faulty master sends CS frames under two      high   One VL per master and one for the CP.    make model (nk_sync_startup,
     master indexes, or a CP with membership 0xFF,         The master index and allowed types come  faulty master on its own VL),
     and a cluster starts or reintegrates on that          from the VL, and a disagreeing payload   make test-net-sync_frames
     one node.                                             is dropped.                              and make test-net-
                                                                                                    faulty_alone
R7   With a single sync VL, a relay switch receives high   Separate VLs per master and for the CP,  make test-precision (three
     IN frames on two ports and the CP on a third,         each with its own expected ingress port  switches) and make test-net-
     so the expected-ingress check fails, or when          and mask in every switch. The ingress    sync_frames (VL on another
     exempted the CP loops back to the CM.                 port is always removed from the mask.    port)
R8   The permanence point omits the last hop's      high   Each node adds its ingress cable delay   make test-precision (cables of
     cable, so clients on 5 ns and 500 ns links            to the transparent clock on reception.   5 to 500 ns, transparent clock
     settle 495 ns apart. Residence measured from          Every timestamp refers to the SFD, and   of every forwarded frame)
     first word out to SFD in leaves 7 byte times          the SFD out is the launch plus the fixed
     per hop (56 ns on GMII).                              latency plus the preamble.
R9   A BE frame whose only destination is over its  high   A frame that no port takes is freed at   make test-nk_buffer (link down
     backlog limit or down is committed with a             commit, and an assertion forbids a       and backlog at commit, no
     reference count of zero, is never freed, and          commit with a count of zero.             commit with a count of zero)
     the leak stops BE traffic.                                                                     and make test-top-drops (no
                                                                                                    destination)
R10  Seven ports release a flooded frame two cycles high   Every read-modify-write table is one     make test-nk_buffer (flooded
     apart, each reads the stale count 7, and the          serialized pipeline that forwards        frame released by eight ports
     frame leaks. Two new stations in one BE set           pending writes, and host commands and    in adjacent cycles) and make
     take the same way, or a learn overwrites a            aging use the same pipeline.             test-nk_lookup (test_learning,
     static entry written between its read and                                                      test_random)
     write.
R11  With an idle wire and 200 ns to a TT window, a high   An untimed frame is taken to start at    make test-top-guard_start_delay
     220-byte BE frame is admitted from now, starts        the later of the wire-free instant and
     about 80 ns later after fetch and crossing,           now plus the specified worst delay from
     and runs 61 ns into the window.                       choice to first word.
R12  A 9,216-byte BE frame on GMII admitted with no medium The guard band adds a margin of W >> 10  make test-dispatch (RC and BE
     slack runs 7 to 37 ns long in synchronized            (refined by S4).                         over line rate), test-
     time because of the port oscillator, and                                                       dispatch-overload (BE at 150%
     pushes the TT launch past its 8 ns target.                                                     or more) and test-top-
                                                                                                    guard_long_be (fail, see the
                                                                                                    README)
R13  An SFD timestamp error of up to one core cycle low    The compensation is centred and follows  make test-top-window_edge and
     on one side lets a TT frame 1 ns after its            the rate of local time, so the error is  test-top-host_throughput
     window be stamped inside it.                          within +/-0.84 ns.
R14  A BE request reads the 1R1W BE table twice, so low    One request every two cycles, against a  make test-nk_lookup
     the lookup cannot take a request every cycle.         worst sustained demand of 0.23 per       (test_random at full request
                                                           cycle.                                   rate)
S1   A long RC frame on a port whose schedule has   high   An untimed head is dropped only when its make test-top-rc_long_gap
     one long gap is skipped through a whole cycle         wire time plus margin exceeds the
     and dropped, although it fits that gap. Under         longest gap of the active bank. An RC
     load, shorter heads can also take the gap from        head skipped through a whole cycle goes
     it every cycle.                                       first in the next gap that fits it.
S2   A switch steps its clock while a sync frame is high   Sync frames are also stamped with the    make test-net-residence_step
     inside it. Residence time taken from local            monotonic count, and residence time is
     time is off by the step, and every node               computed from it.
     downstream applies a wrong correction.
S3   A clock step of minus 5 us moves the next RC   high   RC policing uses the monotonic count,    make test-top-policing
     frame's local timestamp before its policing           and every step is added to the egress's  (backward and forward steps
     instant, so a conforming frame is dropped. The        wire-free instant.                       between RC frames), make
     egress's wire-free instant, kept in local                                                      test-top-guard_step and make
     time, is also off by the step and an untimed                                                   test-top-step_load (steps of
     frame enters a window.                                                                         ns and tens of us, both ways,
                                                                                                    on every port under load)
S4   The W >> 10 margin was sized for the 500 ppm   high   The margin covers the rate correction,   make test-top-guard_margin
     rate correction alone. With the port                  the largest slew and the port clock      (port clocks at +/-100 ppm,
     oscillator 100 ppm off and an unbounded slew,         tolerance (844 ppm in 977 ppm).          RATE and slew at their limits,
     a maximum-length GMII frame runs into the next        SLEW_LIMIT saturates at the value used   SLEW_LIMIT saturation)
     TT window.                                            (244 ppm).
S5   A swap moves a VL's window. With one window    high   Each VL holds one window per bank        make test-top-window_swap
     per VL, frames sent for the new bank are              (win_offset0/1, win_width0/1), chosen by
     checked against the old window and dropped,           the bank active in the ingress port's
     because the VL table cannot change at the swap        cycle that contains the SFD timestamp.
     instant.
S6   An RC frame that ends with an FCS error has    medium Policing and learning updates wait for   make test-top-policing (frame
     already advanced its policing instant, so the         the frame's good end status, are applied with a bad FCS between two
     next conforming frame is dropped. A frame with        before that port's next classification   good ones) and make test-top-
     a corrupt SA is learned before its bad end is         request, and are discarded for a bad     learn (a station whose only
     known.                                                frame.                                   frame has a bad FCS floods)
==== ============================================== ====== ======================================== ==============================

2 Open budget
=============

One budget was found tight but not shown to fail. The low 48-bit half of the
time base adder is a one-cycle accumulation loop at 600 MHz. Synthesis of
nk_time alone at the slow corner, with ideal clocks and no placement, gives
the accumulation 758 ps and a slack of +900 ps at 1.667 ns. The full-size
design has not yet been timed (``make synth``).
