.. ==========================================================================
.. verification.rst : test plan and verification status
.. ==========================================================================

================================
Nickeline-TTE Verification Plan
================================

1 Approach
==========

The chip is verified against the Interface Specification. One
transaction-level reference model (``dv/model``), written from the
specification without reference to the RTL, predicts every forward and drop of
the chip, the frames each port sends and the statistics counters. The
top-level testbench (``dv/tb``) surrounds the chip with XGMII and GMII link
partners on their own clocks with offsets within +/-100 ppm, an AXI4-Lite
driver and an AXI4 host memory. Every simulation starts from random initial
state with assertions on, and every random test uses a fixed seed. Verilator
triggers no edge on an asynchronous clear that is already low at time zero,
so the simulation models of the reset synchronizer and of the core reset
stage release their clear for the first picosecond. Its fall then clears the
stage flops and the crossing sides of a port whose clock has not started, as
the silicon does. A checker of the top-level testbench fails any of the nine
handshake pins of section 12.1 of the Interface Specification that is high
from the fall of i_core_rst_n to the end of the core reset, read 10 ps after
each change of the pins or of the reset window.

The host memory answers the DMA master with a set read and write latency,
random ready and valid on every channel, and read data and write responses
reordered across IDs (in order within an ID). Chosen address ranges answer
SLVERR or DECERR, and a chosen pair of write bursts can be answered a set
number of cycles apart, the first with an error. Its assertions check that
every burst is INCR of 16-byte beats and stays within 4 KiB, that a valid and
its payload are held until accepted, that WLAST marks the last beat, that no
strobe lies below the start address, and that every valid is low while the
core is in reset. The host driver keeps the rings of the host port in that
memory, posts and recycles descriptors, answers the interrupt, and checks every written-back
descriptor (length, ingress port, VL and SFD timestamp against the model).
The specification does not fix the core cycle in which local time starts
after a reset, so timestamps are checked to lie within one window of
2 x 0.84 ns around a common offset, and the offset within 10 ns. Guard bytes
around each receive buffer catch writes outside the frame.

Only the units with the hardest internal rules have testbenches of their own:
nk_buffer, nk_queue (with nk_egress selection), nk_lookup, nk_sync, nk_sched
and nk_csr, beside the wrapper benches of ``rtl/common``. Each checks its
unit against results worked out in the testbench, for most of them by an
independent model of the unit. The other units are verified at the top
level. nk_hostport also has a small directed bench for AXI responses whose
timing to the cycle the chip testbench cannot set, with host memory and an
AXI slave of its own that holds and releases answers on command.

The nk_sync testbench closes the loop through a model of nk_time, which
applies the unit's rate, slew and step commands as the time base section
states, with each step delayed by 0 to 12 cycles as if a timed frame were
staged. Virtual masters on clocks up to +/-100 ppm apart send IN and CS
frames through chosen cable delays and transparent clocks, with an optional
delay that the transparent clock leaves out, and either follow
the master rules of the startup section or send on a fixed time base. A
virtual CM sends CP frames to a client. Each generated frame is taken by
every port in SYNC_PORTS with random ready per port, and reaches the masters
at its launch instant. After every collection the model predicts the state,
SYNCED, the frames sent (type, cycle, membership, VL, SA and launch to the
ns), the slew, step and rate commands and the window faults, and the status
registers are read back against it. Frames are held back for 250 cycles after
each close and for 110 cycles after each step, and groups that the unit steps
to are placed ahead of it, so every step moves local time forward. The model
also numbers the collections from local time as section 9.3 of the Interface
Specification states. It closes the open collection when local time passes
its close, resumes after a step with the collection after the last close or
with the first whose close lies ahead, whichever is later, and numbers afresh
after a SYNC_PERIOD write of a new value.

2 Tests
=======

The tests below run in ``make test``, and ``make test-top`` runs the
``test-top-*`` targets alone. Each top-level target runs on the build of the
chip testbench that the make variable ``TOP_CONFIG_<target>`` names (section
9.1). A target ending in ``-min`` runs its test on a build with all five
features left out, and ``test-top-random_mix-reduced`` runs the random mix on
the 4,096-cell build. A target ending in ``-s`` and a number runs its test
again on that seed, which draws other port clock offsets, initial state and
stimulus (section 2.1). Without the host port, the host tests check only
that port 8 is down, BLK_HOST reads as zero and the DMA master stays idle
with BREADY and RREADY high. ``make test-top-host`` runs every host test on
both kinds of build.
``test-top-loop`` and ``test-top-axi_loop`` run benches of their own without
the chip, and every unit test runs its own testbench.

Every test of the chip testbench ends with the same checks, which the table
does not repeat. Every copy that the model predicts must have arrived, every
counter of every port (the byte counters included) must equal the model's or,
where the model leaves an outcome to timing, lie within its bounds, and every
fault log record must match one that the model expects. The time of each
record must be non-zero and no later than the latest local time the chip has
reached since its core reset, because a backward step can leave it ahead of
local time now. In a test whose model follows local time from the steps it
applies, a record must also lie no earlier than the local time at which its
cause began (the start of the frame on the receive pins, or the register
write), and no later than the latest local time that the model gives. Both
model bounds allow 10 ns, the most by which the chip's local time may lag
simulation time from the end of the core reset. No port may show a wire
error or cut a frame on the wire unless the test allows it, and the DMA
master must stay idle where the host port is absent or unused.

================================= ==================================================================
Target                            Covers
================================= ==================================================================
test-common                       FIFOs in flops (depth 5 and depth 1) and in register-file
                                  storage with the bypass register (80 x 64 and 300 x 8 bits),
                                  asynchronous FIFOs from a port clock into the core, from the
                                  core to a GMII clock and between nearly equal clocks, in flops
                                  and in register-file storage, each with the write side, the
                                  read side, a one-cycle pulse on each side and both sides reset
                                  in mid-traffic, and pulse synchronizers in both directions and
                                  between nearly equal clocks: every pulse delivered once, a
                                  source reset alone makes no pulse, and a pulse sent in the last
                                  source cycle before a source reset or the first one after it,
                                  or just after a destination reset alone, arrives once
test-common-tiled                 the same benches built with ``NK_RAM_TILED``, so that the FIFOs
                                  of 1,024 bits or more run on the tiled macro view with macro
                                  models
test-common-ram                   single-port and 1R1W RAM wrappers at sizes that pick different
                                  macros and tilings, with and without early controls: random
                                  reads and writes, some within a few addresses of a pending
                                  write, against a model that returns the old contents on a
                                  same-cycle write and holds read data until the next read;
                                  array view
test-common-ram-s11               the same bench on seed 11, whose initial state starts the
                                  early address flops of the 1-, 3,000- and 4,500-entry RAMs
                                  past their last entry
test-common-ram-tiled             the same bench on the tiled macro view with macro models
test-nk_buffer                    cell data and SECDED (injected single and double errors), free
                                  list, commit and pruning, quotas and backlog limits, reference
                                  counts with releases in adjacent cycles, reset in mid-traffic,
                                  conservation of cells, no output before initialization, a free
                                  list run dry under a quota lowered below its use, with writers
                                  held and frees appended to the empty list; 3,000 frames on seeds 1
                                  to 3 at 256 cells and on seed 1 at 16,384 cells. The full phase of
                                  the 256-cell runs fills TT and BE to quotas that sum to NUM_CELLS,
                                  with RC at 0 and reads held. With every class at its quota and no
                                  cell free, the writers must go on taking cells and refusing them
                                  for quota (at least 20 of each in 400 cycles), and every cell is
                                  free again once reads resume
test-nk_queue                     every queue type, enqueue and dequeue meeting on one queue, TT
                                  limits, egress class order (sync, RC round robin, BE strict and
                                  deficit round robin), release exactly once, link flaps, double
                                  errors, the TT queues drained after dispatch stops, a link down
                                  of 1 and 6 cycles with RC, BE and TT frames queued before it
                                  drained and those queued after it kept, reset in mid-traffic;
                                  the queue bench on ports 2 and 8 and the egress bench on ports
                                  1 and 8, each on a fixed seed
test-nk_lookup                    VL, VLAN and BE tables, host writes racing lookups, BE insert and
                                  delete with full sets, learning and aging, reset in mid-traffic,
                                  each learning request seen by the next lookup of its port behind
                                  up to 12 queued requests and host commands, a burst of 64
                                  requests overflowing the queue and counted in LEARN_LOST, a
                                  lookup held behind its own port's learns while the lookups of
                                  other ports pass it; run on the default bench build and on one
                                  without learning
test-nk_sched                     the window stream of ports 0 and 6 across forward and backward
                                  clock steps, small and large and of whole cycles, against the
                                  windows unrolled in the testbench from the entries and the steps:
                                  no window fires twice, none is missed that section 10.4 fires,
                                  and the VL of each matches. A backward step may come while
                                  windows taken before it have not started, which then fire once
                                  at their starts, and while the windows passed by the catch-up
                                  after ENABLE are still being offered; a directed run and eight
                                  random seeds. Two bound runs step port 0 within a cycle and
                                  across 1, ~400, ~2,000, ~5,000 and ~1,000,000 boundaries, and
                                  back, with cycles of 10 us, 1 ms and 1 s and banks of 1, 32,
                                  2,500 and 4,096 entries at least 240 ns apart, landing before
                                  a window, just before a boundary or anywhere. After each step
                                  the first window that starts L_CATCH core cycles or more after
                                  it, found in the unrolled schedule, must be at the head of the
                                  stream with its VL within L_CATCH core cycles (section 10.4),
                                  and every later window must fire. Three dense runs give ports 0
                                  and 6 banks with windows exactly 100 ns apart, 100 to 240 ns
                                  apart, or in runs 100 ns apart with gaps, across the cycle
                                  boundary too, with up to 4,096 entries and cycles of 10 us to
                                  1 s, and step 192 times within a cycle, across one, thousands
                                  and a million boundaries, and back, half of the steps announced
                                  in the core cycle in which a window starts or one or two cycles
                                  after it, a third with table reads of one port meanwhile. The
                                  egress takes every window within L_TT in the cycle in which it
                                  is offered. After each step the first window offered on each
                                  port must come within L_CATCH core cycles plus one for each
                                  table read of that port, repeat no window that has fired or has
                                  been taken, pass over none and come no earlier than the last
                                  window whose start the step passed. The first window that starts
                                  L_CATCH core cycles or more after the step must be offered by
                                  then, with every window between the two offered in order, and
                                  each table word read must be the one written. The edge run
                                  steps in turn forward within the cycle, back across one
                                  boundary, forward while local time is still behind the latest
                                  reached and forward to just short of it, each announced in the
                                  core cycle in which a window starts or one or two cycles after
                                  it, under the same checks. In every run no port offers a window
                                  in the cycle that shows a stepped time or in the next
test-nk_csr                       stand-in units answering at random delays, a unit answering in
                                  the last cycle before the time-out and one cycle later, a unit
                                  that takes a request and never answers, one that never takes it,
                                  SLVERR, FAULT_CSR_TIMEOUT records and interrupt, the late answer
                                  dropped, the next access to each unit, time-outs of two units
                                  in a row logged in order, a core reset while an answer is
                                  owed, a unit that takes a second request while it owes an
                                  answer and sees none until the late answer has come, events
                                  of a core unit and of a port's own MAC or host port on one
                                  counter in one cycle
test-nk_host                      a receive write-back answered SLVERR and the write-backs of the
                                  next one to three frames answered OKAY in the following cycles,
                                  one per cycle (CONS stays at the failed descriptor, no
                                  CNT_TX_FRAMES, every frame counted CNT_DROP_HOST_RING, one
                                  FAULT_AXI_ERROR), and a transmit frame read failing at its last
                                  beat in the cycle that frees the next frame's start (the frames
                                  already started end with an error, the next descriptor is not
                                  read). A frame that arrives while the fetch of newly posted
                                  receive descriptors waits at the read address channel waits
                                  and is written, and the next one finds no free descriptor and
                                  is released. Frames that arrive after HOST_CTRL.ENABLE returns,
                                  while earlier frames wait for their write answers, are all
                                  written. While eight frames wait for their write-back answers,
                                  a ninth does not start its write. 10 runs on fixed seeds
test-nk_time                      host steps (STEP_LO then STEP_HI) and steps of the synchronization
                                  command: 20 edge sizes (every step whose low 16 ns bits are all
                                  ones, their neighbours, 0 and both extremes) from both sources at
                                  nominal rate and once more at the upper or lower rate limit, and
                                  400 random sizes with the egress hold raised at random. Each step
                                  is reported once with its own size, STEP_COUNT goes up by one, and
                                  local time moves against the monotonic count by exactly the size
                                  reported, in the cycle it is reported and in no other. Every
                                  step is announced on o_step_next in the cycle before it is
                                  reported, and no announce goes unreported
test-nk_sync                      register rules and refusals (SYNC_K of 3, thresholds of 1, a
                                  cold-start window not above the listen time), CS or IN frames of
                                  one master alone, masters with out-of-phase listen timers meeting
                                  in one window, a master on a wrong time base, two cliques merging
                                  at the CM and at a client, loss of every master and reintegration,
                                  k of 0, 1 and 2 with 2k + 1 masters and one fewer, every pair of
                                  SYNC_THRESH and SYNC_K values against the 2 x SYNC_K + 1 rule,
                                  collections short of 2k + 1 masters that neither report SYNCED
                                  nor clear the failure count (two between full ones leave the CM
                                  in SYNC and three reintegrate it), a cold start on two masters
                                  with k of 1 that never finds a full collection, the midpoint over
                                  random deviations with rate correction, reset in mid-operation with
                                  a frame held by backpressure and a register access in the first
                                  cycle after reset, SYNC_CTRL writes that disable the unit or
                                  change its role, a TENTATIVE CM with one IN frame per collection,
                                  a host step at the CM and at a client, a client whose
                                  collections close in the next cycle with INTEG_CYCLE read after
                                  a SYNC_PERIOD write and after steps short of, past and back
                                  across the close, a client in INTEGRATE whose SYNC_PERIOD is
                                  written in mid-cycle from 10,000 to 20,000 and then to 7,000, with
                                  INTEG_CYCLE and every close instant against local time and a step
                                  back across a close at the new period, SYNC_PERIOD written to
                                  1 s and back with a step of 1.5 to 6.5 cycles back or of about
                                  65,533 cycles forward in between, masters that follow the
                                  compression master with IN frames 40 ns late (SYNC_BIAS loads
                                  40 ns and the CM never slews), the delay then raised to 100 ns
                                  (SYNC_BIAS 1/64 of the way per collection, still no slew) and a
                                  host step that clears SYNC_BIAS, a client in INTEGRATE stepped
                                  back across 2 to 40 closes (first across those of collections 9
                                  to 19 with collection 20 open) and forward across 65,534 closes
                                  from collection 7 and across counts up to about 400,000, most of
                                  them 65,527 to 65,535 more than a multiple of 65,536, each
                                  landing 3 to 6 us from a close, also at a random period after a
                                  SYNC_PERIOD write, with a forward step followed by a step back
                                  before a close that it passed, INTEG_CYCLE read 100 core cycles
                                  after each step and then without pause against the model's
                                  numbering, every change of it a close that the model must make,
                                  and a random mix; 49 runs on fixed seeds
test-regs                         ``sw/nk_regs.h`` against ``nk_pkg`` and ``nk_csr_pkg``: every
                                  register, block and table address and size, the port register
                                  offsets and interrupt bits, the port and counter counts, the
                                  counter, fault and class codes in both directions, the VL entry
                                  fields and the byte counter offsets; the header compiles as C99
                                  with ``-Wall -Wextra -Werror``
test-top-loop                     XGMII and GMII link-partner models and the scoreboard in
                                  loopback without the chip: the frames of the full-load case,
                                  then one frame with a code error on each port, which the
                                  scoreboard must see cut; no wire error
test-top-smoke, -min, -s11        one BE frame to port 1 and one RC frame to port 3 through the
                                  chip
test-top-full_load, -min, -s2     every port offered line rate, 64 to 9,216-byte frames with 69-byte
                                  frames among them, unicast, multicast and flooded traffic, order
                                  per class, no loss, send rate while frames wait
test-top-drops, -min, -s2         receive, VL, VLAN and destination errors, RC policing with a
                                  10 us gap, an RC quota of zero cells, a BE backlog limit of zero
                                  cells on port 1 and the link of port 3 down at commit, each with
                                  its counter and fault record and the per-VL counters of the
                                  policed VL
test-top-link_mc, -min            link of port 2 down 100 to 400 bytes into a multicast frame that
                                  it sends: that frame cut with /E/, the other copies delivered,
                                  and the frames committed after the link returns sent
test-top-reset, -min              core, port receive and port transmit resets alone in
                                  mid-traffic: a register read presented in the first cycle after
                                  the core reset and taken one cycle later, a frame before
                                  INIT_DONE, a frame in the first cycle after the receive reset
                                  of port 0, and more frames after three transmit resets of port
                                  2 while port 3 sends to it. Each port reset falls at a drawn
                                  point 0.1 to 1.57 ns before a core edge, and the edge checkers
                                  of the testbench fail any crossing input of the MAC (transmit
                                  ready, receive valid and alive, link, the delivery gate and
                                  output of each pulse crossing into the core, the send and
                                  transmit reset view at the source of the launch crossing,
                                  transmit valid at the port, receive ready at the port) that
                                  changes between edges of the clock that samples it while the
                                  logic behind it is out of reset
test-top-regmap, -min             reset values of the global, lookup and port blocks, read and
                                  write registers with reserved bits reading zero, port CTRL,
                                  read-only registers ignoring writes, SLVERR on unmapped
                                  addresses, the quota refusal with its status bit and fault
                                  record, o_irq and the IRQ_CAUSE W1C, a full fault log and its
                                  OVERFLOW flag, and the table windows (staged VL entry, VLAN
                                  word, BE commands with the set index of the worked example and
                                  a full set, the read-only policing state and per-VL counters)
test-top-policing, -min           local time stepped 10 s forward and then 5 s back, its lead over
                                  the monotonic count checked after each step; after the backward
                                  step a frame at legal spacing on the monotonic count forwarded
                                  and one right behind it policed; a frame with a bad FCS at a
                                  legal instant between two good ones leaves the policing state
                                  as it was, so the next good frame is accepted, and is counted at
                                  the verdict with no policing drop; the policing state N of each
                                  VL within 100 ns of the model
test-top-port_enable, -min        a disabled port neither sends nor forwards, and passes the same
                                  traffic once it is enabled again
test-top-fault_time, -min         fault records of the ingress (unknown VL, wrong ingress port,
                                  DA[15:12] not zero, TT frame outside its window, on XGMII and
                                  GMII ports) and of nk_csr (quota write over NUM_CELLS) caused
                                  before any step, after a host step of +6,000,000,007 ns and
                                  after one of -4,000,000,003 ns, so that local time is seconds
                                  ahead of simulation time and the last records lie below those
                                  before them; TIME_NS after each step within 10 ns of the
                                  model's local time, and every record's time within the model's
                                  bounds
test-top-link_fault, -min         XGMII local and remote fault on one port: link down and up in
                                  LINK_STATUS and IRQ_CAUSE.LINK, remote fault or idles sent, frames
                                  to the port pruned, link up 128 columns after the last set, runs
                                  of three sets or of both types starting no fault, four sets
                                  starting one, a change from local to remote fault and back during
                                  a fault with the link held down and no LINK interrupt, and the two
                                  fault counters
test-top-rx_overflow, -min        every port receives 69-byte frames back to back on a receive clock
                                  three times its nominal rate, more than the buffer can write:
                                  every frame that the chip does not forward counts CNT_RX_OVERFLOW
                                  and nothing else, every other frame is forwarded and counts
                                  CNT_RX_FRAMES, and traffic at the nominal rate is lossless again
test-top-mac_tx_short, -min       pairs of a 1,028 or 1,044-byte frame and a 64 or 100-byte frame
                                  right behind it, to an XGMII and a GMII port at once, the short
                                  frame in the transmit MAC before the long one ends and nothing
                                  behind it; each pair must leave within 40 us, before the next
                                  is sent
test-top-axi_loop                 host memory against a behavioral AXI4 master without the chip,
                                  with data, strobes, error responses, responses reordered across
                                  IDs and beats of different IDs interleaved
test-top-host_rings, -min         reset values of the host block and no AXI4 request before
                                  HOST_CTRL.ENABLE, then the host port on all six rings with ring
                                  wrap, a full transmit ring in one producer write, empty rings,
                                  stored lengths 60 to 9,212 with short frames at all 16 buffer
                                  alignments, descriptor lengths of 59 and 9,213 skipped and logged
                                  as FAULT_HOST_LEN, TX rings served TT, then RC, then BE, receive
                                  timestamps and write-back against the model, host RC frames
                                  policed on their time of entry, and every HOST_IRQ_CAUSE bit but
                                  the AXI error seen and served
test-top-host_rx_drop, -min       starved receive ring, too few descriptors, buffers too small and
                                  exactly large enough, CNT_DROP_HOST_RING
test-top-host_ring_stop, -min     receive ring stopped by an AXI write error and a starved ring while
                                  RC and BE run between network ports with a small RC quota, with no
                                  loss elsewhere, every cell returned, and the ring restarted
test-top-host_axi_error, -min     read SLVERR and DECERR (frame data, descriptor) and write DECERR
                                  and SLVERR (frame data, write-back), each stopping its own ring
                                  only, with fault record, interrupt and restart
test-top-host_wb_error            64-byte frames back to back for one receive ring, the write-back
                                  of the descriptor at CONS (or of the one after it) answered
                                  SLVERR and the next write-back OKAY in the following core
                                  cycle, on the BE, RC and TT rings, with 2 to 4 frames and CONS
                                  at the first, a middle and the last descriptor: the ring stopped
                                  alone, CONS on the failed descriptor, the ring's HOST_IRQ_CAUSE
                                  bit set only if CONS advanced, one FAULT_AXI_ERROR record,
                                  CNT_TX_FRAMES of port 8 counting no frame from the failed one on
                                  and CNT_DROP_HOST_RING counting each of them, a frame for the
                                  stopped ring released and counted, and the restarted ring taking
                                  frames from the failed descriptor on
test-top-host_wb_stop             three of those cases with the next write-back answered 40 core
                                  cycles after the failed one
test-top-host_ring_wait           eight descriptors posted to an empty receive ring of 16 while
                                  ARREADY (the fetch) or AWREADY (the frame writes) is held low
                                  for 1.5 to 3 us, and one to five frames of the ring's class
                                  arriving at once, on each receive ring with each channel in a
                                  drawn order: every frame written once the channel moves and
                                  counted CNT_TX_FRAMES, with no CNT_DROP_HOST_RING. The rest of
                                  the descriptors then take frames, two more frames find the
                                  ring with no free descriptor and are released and counted
                                  CNT_DROP_HOST_RING with every cell returned, and a ring
                                  stopped by a write error releases and counts its frames while
                                  three descriptors are free, then takes frames again from the
                                  failed descriptor after the restart. Every fate and count
                                  comes from the reference model
test-top-host_reset, -min         core reset with DMA reads and writes open, host block read in the
                                  first cycle after it, no request until HOST_CTRL.ENABLE, and the
                                  host port working again once enabled
test-top-host_throughput, -min    1,518-byte frames each way at once with 500 ns reads, at least
                                  10 Gb/s each way, written to results.txt in the run folder; every
                                  access to the global registers, the host block and the port
                                  blocks answered within 8 core cycles, at least 200 of them while
                                  DMA reads are open (the same monitor runs in every test that
                                  starts the host port)
test-top-host_tt, -min            twelve host TT frames, one per 20 us cycle, each of which must
                                  leave port 0 between 25.6 and 150 ns after its window start,
                                  with a spread of at most 8.07 ns (one core and one port clock)
================================= ==================================================================

The schedule tests below drive the chip with the schedule model attached to
the reference model. It predicts the acceptance window verdict of every TT
frame, the window in which each TT frame is launched or the counter and fault
with which it is dropped, and the untimed heads dropped by the guard band. A
monitor on every port takes local time from the time base at each core clock
edge and fails the test when any frame other than the window's own TT frame is
on the pins between a window's start plus T_FIX and its end plus T_FIX, both as
a check of every frame and as a concurrent assertion.

The acceptance window tests place each SFD through the receive clock of the
port, which runs 100 ppm fast, so the fraction of a nanosecond at which an SFD
lands moves by 0.4 ns and 0.64 ps from one clock edge to the next. A frame in
the first or last nanosecond of its window lies 0.88 to 0.98 ns inside the
edge, and a frame 1 ns outside lies 1.01 to 1.10 ns outside it, so the
+/-0.84 ns bound of the receive timestamps decides every verdict.

The guard tests add a guard band model (``dv/model/nk_guard_model.svh``). It
records every step of the time base with its size, so that instants on both
sides of a step are compared in local time continued across it. For every RC
and BE frame a port sent, the first word plus W + (W >> 10) must come no later
than the start of the next window that opened on the port, because the guard
band counts S no earlier than the first word. The expected outcome of each
frame that a case places near a window comes from the same rule.

The long-gap and held-head tests record every gap between the fired windows
of a port from the schedule model (``dv/model/nk_model_plan.svh``). A gap fits
a head surely when W + (W >> 10) is within its usable part, never when it
exceeds the gap less T_FIX and D_START, and either way in between, as section
6.4 of the Interface Specification gives it. A head that fails is taken as
surely held a cycle and twice 20 ns after the latest instant at which it can
have reached the front of its queue, a bound each test states from the
receive pins or from the first word of the frame ahead of it. It must then
leave no later than the first gap that surely fits it and opens more than
20 ns later, and first in that gap. It may leave earlier in any gap that can
fit it, because the round robin may choose it before it is held.

The stamp test takes local time from the time base at every core edge, so
that its expected stamps need no common offset. STEP_HI is written with no
random delay, at the falling core edge that places the step where the case
needs it, from the latency of the write to the step measured twice for each
step size beforehand. The SFD is placed on the receive edge, among the next
sixteen, that brings the step closest to the target, so that every lead is
reached to within a fraction of a nanosecond and is then measured. Local
time at the SFD is interpolated between the core edges on either side of it,
as section 6.5 of the Interface Specification gives it. A step applied
within 0.84 ns of the SFD on either side may be in the stamp or not by that
section, so the stamp may then hold either reading, and the egress copy may
then be sent or dropped. Sync frames, which are stamped by the same rule, are
not sent, because the reference model does not predict the transparent clock
of a forwarded sync frame and their copies could not be matched.

=================================== ==========================================================
Target                              Covers
=================================== ==========================================================
test-dispatch                       first word of at least 10,000 TT frames on all eight ports
                                    against window start plus T_FIX, every port receiving at
                                    full load, and every egress port offered RC and BE above
                                    its line rate from two or more network ports and the host
                                    port (BE flooded in a VLAN per XGMII ingress port, RC on
                                    two-port links, host broadcasts), so that every egress
                                    queue stays backlogged; no TT or RC loss, no frame in
                                    another class's window; counters read once USED_TT,
                                    USED_RC and USED_BE are 0, FREE_CELLS is whole and every
                                    wire is idle, within a bound from the copies still
                                    expected at each port's line rate; the offered load per
                                    egress port and class, measured from the frames as sent
                                    with the model's destinations, and the dispatch figures go
                                    to ``results.txt`` in its output folder
test-dispatch-overload              the same with BE flooded to all five other XGMII ports per
                                    VLAN, RC at half the share and host broadcasts at 3 Gb/s
                                    instead of 1.5, so that BE alone is offered at 150% or
                                    more of every egress port's line rate, counted from the
                                    frames offered and printed per port; the run fails if a
                                    port is offered less. Register accesses wait up to 70,000
                                    core cycles, past the register slave's own limit, so that
                                    an access held by a unit ends in the slave's SLVERR
test-top-window_edge, -min          TT frames 1 ns before and after their acceptance window
                                    dropped and logged, frames in its first and last
                                    nanosecond forwarded
test-top-rx_ts_rate, -min           RATE at +500 ppm and then -500 ppm, TT frames from an XGMII
                                    and a GMII port with their SFD 0.86 to 0.98 ns before or
                                    after each edge of their acceptance window: each verdict as
                                    the 0.84 ns timestamp bound fixes it
test-top-sched_swap                 swaps whose first window is at offset 0 and at offset 1 of
                                    the new cycle, requested too close to the nearer boundary,
                                    with the cycle length changed from 10 to 12 us and back;
                                    IRQ_CAUSE.SCHED set only at the boundary and the new bank
                                    active after it
test-top-sched_swap_long_frame      swap requested while a 9,216-byte BE frame is on the wire,
                                    on an XGMII and a GMII port
test-top-guard_long_be              9,216-byte BE frame on GMII ready just before a TT window
test-top-guard_never_fits, -min     RC and BE heads longer than the longest gap dropped and
                                    counted, later frames sent
test-top-guard_start_delay          BE frames ready 450 to 70 ns before a window on an idle
                                    wire
test-top-tt_stale, -min             TT heads over a cycle old and longer than their window
                                    dropped at staging
test-top-tt_limit, -min             TT queue limits of 0 and 2 at commit
test-top-tt_sync_loss, -min         FREE_RUN cleared and SCHED_CTRL cleared with a frame staged,
                                    drain, pruning while inactive, BE passing a staged frame
test-top-slew_dispatch              slews of +30 and -30 ns across many windows, steps of
                                    +1,500 and -1,500 ns requested while a frame is staged
test-top-guard_step, -min, -min-s15 forward steps of about 3.5 us and backward steps of 3 us,
                                    written to STEP_LO and STEP_HI while a BE frame is on the
                                    wire of XGMII port 1 and GMII port 7: the BE frame behind
                                    it waits for the next window after the forward step, which
                                    passes over an empty window, and leaves before that window
                                    after the backward step; without a step it waits for the
                                    empty window and leaves before the next
test-top-guard_margin, -s12         9,216-byte BE frames that fit 32 ns ahead of a TT window and
                                    miss the next by 1 ns, on XGMII and GMII, with the port
                                    clocks at -100 ppm and RATE and the slew at their positive
                                    limits, then at +100 ppm with both at their negative limits;
                                    the rate of local time per core cycle in each phase;
                                    SLEW_LIMIT and RATE saturation
test-top-guard_drr                  every BE queue of XGMII port 1 and GMII port 7 weighted,
                                    with a longest gap of T_FIX rounded up, D_START, 41 ns and
                                    the reservation of a 1,500-byte frame after window A, and
                                    every other gap 1 ns short of that reservation from the
                                    earliest start. A 1,500-byte head that waits through A
                                    leaves in the long gap, no later than D_START and 38 ns
                                    after the end of A on the pins, alone with a quantum that
                                    covers it and
                                    again after rounds of a 400-byte quantum beside a second
                                    weighted queue. The 1,501-byte head ahead of it is dropped
                                    and counted CNT_DROP_GUARD, and the frames behind it leave
test-top-dstart_load                every network port chooses a 1,500-byte BE frame (a flood
                                    from port 0, a unicast to port 0) as its window A ends, in
                                    a 20 us cycle, XGMII port 1 and GMII port 7 50 ns after the
                                    six others, so that they ask for their first cells while
                                    the others fetch. The gap after A fits the frame from its
                                    opening only. Over 8 cycles the first word of every port
                                    lies no later than D_START and 38 ns after the end of A on
                                    the pins, that is within D_START of the latest choice that
                                    the choice bound allows, because no pin or specified
                                    signal shows the choice. Every untimed frame ends before
                                    its next window. The host port is not loaded
test-top-step_load                  the schedules and full load of the dispatch target, fed
                                    one window ahead in the local time of the moment, with 16
                                    steps at random instants (1 to 9 ns and 12 to 45 us, each
                                    forward and back) and a forward step replaced by another
                                    while it waits: no frame in another class's TT window,
                                    windows that a forward step passes skipped and their
                                    frames sent in the VL's next window or dropped there as
                                    over a cycle old, and a window whose staging instant a
                                    forward step passed sending its frame or none by the
                                    L_STEP rule of section 10.4 of the Interface
                                    Specification, each as the model predicts, no RC loss; a
                                    TT frame committed less than L_TT before its window
                                    accepted in that window or the VL's next; after each step,
                                    CYCLE_START and CYCLE_COUNT of every port as the model
                                    gives them (the cycle that holds the new local time after
                                    a forward step, the cycle kept after a backward one);
                                    STEP_PENDING set while a forward step waits, no jump of
                                    local time while it is set, STEP_COUNT up by one and local
                                    time moved by the last value requested for each step. The
                                    replacing request is written just after a frame starts on
                                    a GMII wire, once every port has had a window after the
                                    step before, and the test checks that this frame is still
                                    on the wire at the second request. The L_STEP rule and
                                    the T_FIX bound apply after every forward step, whatever
                                    the cycles passed and the entries of the bank. The runs
                                    on seeds 15, 17 and 20 are listed in section 2.1
test-top-step_sizes                 16 host steps on an idle chip, among them every step whose
                                    low 16 ns bits are all ones (65,535, 0xFFFF_FFFF, -1,
                                    -65,537 and -0x1_0000_0001 ns) and their neighbours: each
                                    applied, STEP_COUNT up by one, and local time moved against
                                    the monotonic count by the value requested, within 200 ns
test-top-step_staged                host steps of +2,500 and -2,500 ns and a host slew with a TT
                                    frame staged; as a client, a step forward on the first CP,
                                    a slew on the next and a step back after reintegration, each
                                    at a close with a TT frame staged; 32 steps of 1 ns swept
                                    across the staging instants of eight windows; the frame of
                                    each window one cycle later neither missed nor doubled
test-top-sync_period                a client in INTEGRATE on a SYNC_PERIOD of 10,000 ns for 30
                                    to 60 us, then SYNC_PERIOD written to 20,000 ns and later
                                    to 10,000, 12,500 or 15,000 ns, each write in mid-cycle and
                                    at least 1.5 us from every close at both periods:
                                    INTEG_CYCLE 100 core cycles after each write showing the
                                    collection open at the new period (the first whose close,
                                    n x SYNC_PERIOD + 2 x MAX_TX_DELAY + COMP_DELAY +
                                    ACC_WINDOW + 1,000 ns, lies ahead), every close read from
                                    INTEG_CYCLE within 300 ns after its instant and one period
                                    after the last, and the client still in INTEGRATE with
                                    SYNC_OUTSIDE and REINTEGRATIONS at 0. The run on seed 3 is
                                    listed in section 2.1
test-top-step_stamp                 TT frames from XGMII port 0 and GMII port 6 to the host
                                    port, each with a step applied from 40 ns before to 40 ns
                                    after its SFD, every 2 ns bin of that span filled for each
                                    port and each step of +24, -24, +20,000 and -20,000 ns:
                                    the stamp of every written-back descriptor within 0.84 ns
                                    of local time at the SFD instant; then steps of +20,000 and
                                    -20,000 ns from 40 ns before to 40 ns after the SFD in 10 ns
                                    steps, with the frames also sent to a window of port 1 or 7
                                    that opens 3 to 4.25 us after the SFD in a 10 us cycle, so
                                    that the stamp decides whether the frame is sent or dropped
                                    as over a cycle old: the frame seen on the wire, or its
                                    absence, against that rule and against the model. Lead,
                                    expected and seen stamp and egress outcome of every frame
                                    go to ``results.txt``
test-top-step_cycles                XGMII port 1 and GMII port 7, each with one bank of a 10 us
                                    cycle and one TT window at 9,000 ns a little longer than a
                                    64-byte frame, FREE_RUN set; host steps of 400, 1,200,
                                    2,000 and 5,000 whole cycles, each landing 4,000 and then
                                    3,400 ns before the window, with a 64-byte frame of the
                                    window's VL received from XGMII ports 0 and 2 just after
                                    the step. By the rule of section 10.4 of the Interface
                                    Specification for a window L_TT or more after the step,
                                    which the model applies with no other outcome, every frame
                                    leaves at its window start plus T_FIX within one port clock,
                                    and CNT_DROP_TT_LATE and the fault log stay empty; before
                                    each step, CYCLE_COUNT and CYCLE_START as the model gives
                                    them. The lead, first-word offset and error of every frame
                                    go to ``results.txt``
test-top-step_walk                  XGMII port 1 with a 1 ms cycle in which the window of one
                                    VL at 800 us follows 2,400 empty TT windows 300 ns apart
                                    (written through the shared staging registers, words 1
                                    and 2 once). Local time is placed by steps, so no whole
                                    cycle is simulated: steps within the cycle and across one
                                    boundary land 3,400 and 3,800 ns before the window, a
                                    64-byte frame of its VL is received just after each, and
                                    each frame leaves at the window start plus T_FIX with
                                    CNT_DROP_TT_LATE and the fault log empty, as in
                                    test-top-step_cycles
test-top-tt_link_mc                 link down in the middle of a multicast RC frame while TT
                                    runs on three ports
test-top-be_overload                BE at three times line rate into one port with TT and RC,
                                    BE at half line rate into another with no loss
test-top-rc_long_gap, -min, -s14    one gap of port 1 fits a 1,500-byte RC frame from its start
                                    but not behind any other frame, while short RC heads in
                                    seven queues and BE wait for every gap: four long frames
                                    each leave no later than the first long gap that opens
                                    once they are held, and first in that gap; RC and BE heads
                                    longer than the longest gap, and a BE head that fits it
                                    only on paper (more than its usable part), dropped and
                                    counted, the long frames not
test-top-rc_held                    XGMII port 1 and GMII port 7 each have one gap per cycle
                                    that fits a long RC frame (1,500 and 600 bytes) from its
                                    opening only, and short gaps that fit every short frame
                                    and never the long one. Short RC and BE frames are offered
                                    at 80% of the line rate, above what the short gaps carry,
                                    beside six and four long RC frames in queue 7. Each long
                                    frame leaves no later than the first long gap that opens
                                    more than 20 ns after it is surely held, and first there.
                                    Every short gap that opens while long frames wait, and in
                                    which a short head waits, carries a short frame (100%
                                    expected, and a head must wait in at least 90% of those
                                    gaps), no TT or RC frame is lost, and every untimed frame
                                    ends before its next window
test-top-window_swap, -min          four ingress ports swap between 10 us and 12 us banks and
                                    back, with each frame's VL written before the request:
                                    frames in the last old cycle judged by the old bank's
                                    window and in the first new cycle by the new one, at the
                                    first and last ns and 1 ns outside each edge and 25 ns from
                                    the boundary on either side, a VL whose window moves with
                                    the swap, and frames past the boundary the old cycle length
                                    would give
test-top-sched_readback             entries in both banks of every port, the first and last
                                    index among them, read back word by word in another order,
                                    word 3 reading zero
=================================== ==========================================================

The service order tests below hold a GMII egress port with an empty TT
window (FREE_RUN set) while its queues fill, because the specification bounds
only from one side how far ahead of the wire the egress chooses its next
frame, and no untimed frame is chosen inside an opened window. A service order model in the
reference model (``dv/model/nk_model_order.svh``) then gives the exact order of
every frame after the window: RC round robin, strict BE queues from the
highest, and deficit round robin over the weighted queues, each from its state
after reset. The learning tests attach a model of the learning rules, the
static flag and the age of every BE entry, and read the BE table window back
against it. In the ``-min`` runs, every frame to a station that would be
learned floods.

=================================== ==========================================================
Target                              Covers
=================================== ==========================================================
test-top-order_dwrr                 five weighted BE queues with quanta of 60 to 800 bytes and
                                    frames of 60 to 300 stored bytes: exact order, and the
                                    bytes of every pair of queues within 1 + M_j / Q_j quanta
                                    of each other after every choice while all queues hold
                                    frames; shares in ``results.txt``
test-top-order_strict, -min         RC, strict BE queues 4 to 7 and weighted queues 0 to 3
                                    waiting together, a 9,216-byte frame in the queue with the
                                    smallest quantum, and a second burst of RC and strict frames
test-top-order_rc                   RC round robin over seven queues with one to four frames
                                    each and strict BE frames among them, and a second burst
                                    that finds the search where the first left it
test-top-lookahead                  9,216-byte BE frames backlogged on XGMII port 1 and GMII
                                    port 7, and one short RC frame at a time whose reception
                                    ends 2,500 or 220 ns (XGMII) and 6,000 or 2,500 ns (GMII)
                                    before the wire-free instant F of the BE frame on the wire,
                                    or 40 to 60 ns after it. The order model takes the frame to
                                    reach the head of its queue between the end of its
                                    reception and 1,500 ns later. It goes before the next BE
                                    frame when it is there T_RC before the last byte of the BE
                                    frame on the wire leaves the pins, and behind it when it
                                    can reach the head only after that next frame has begun on
                                    the pins, since the specification bounds the choice only
                                    from below (D_AHEAD) and by the line rate; in between
                                    either order passes. Each RC frame must start within the
                                    largest gap and two port clocks of the end of the frame it
                                    follows, and its latency from reception is checked against
                                    that bound; figures in ``results.txt``
test-top-sustained, -min            every network port at line rate and the host port as fast
                                    as its rings go, alternating 65- and 69-byte frames, over
                                    20,000 frames checked against the model, no loss, every
                                    port fed by a network port sending at line rate; rates in
                                    ``results.txt``
test-top-random_mix, -s2            random sizes and classes at line rate, 2,000 frames on each
                                    10G port drawn from seeds 1 and 2, multicast RC and flooded
                                    BE oversubscribing some ports by a few percent, no loss
test-top-random_mix-reduced         the random mix of seed 1 on the reduced build (NUM_CELLS
                                    4,096), where the oversubscribed ports fill the RC and BE
                                    quotas: every frame that the model admits delivered, and
                                    CNT_DROP_QUOTA of each port no lower than the drops that
                                    the model predicts from the occupancy of each class and no
                                    higher than those plus the frames whose verdict it leaves
                                    to timing and that did not arrive; the counts per port in
                                    ``quota.txt`` of the run folder
test-top-learn, -min                learning from flooded frames, unicast to the learned port,
                                    a station move, static entries that learning leaves alone,
                                    a key learned and then made static, a full set and
                                    LEARN_FAIL, no learning from a bad FCS, a group SA, a VLAN
                                    drop, a critical frame or with learning off
test-top-learn_age                  aging period of 2^16 core cycles: a silent station present
                                    with age 2 or 3 just before three periods and gone just after
                                    four, a refreshed one with age 0 or 1, a static one kept
test-top-learn_host, -min           host moves of a static entry under line-rate traffic to it,
                                    each frame reaching the old or the new port exactly once; a
                                    host insert and a host delete meeting the learning of the
                                    same key; LEARN_LOST 0 here, under the sustained load and
                                    in the random mix, which learn from every frame
test-top-link_fault_load            local fault on a port in the middle of a frame it sends,
                                    while it sends, receives and takes multicast RC at line
                                    rate: the frame cut by a column of /E/ in every lane and
                                    remote fault sent from the next column, no loss elsewhere,
                                    held frames delivered after the fault
test-top-reset_phase, -min, -s3     BE, RC and TT both ways on every port while the receive
                                    reset and the transmit reset of each port are asserted
                                    alone, one at a time, in mid-frame, in the second half of
                                    the port's own cycle and at a drawn offset from the
                                    nearest rising core edge (on it in a tenth of the draws,
                                    within 5 ps in a third), held for 1 to 1,000 port cycles
                                    and released the same way. A frame overlapping a receive
                                    reset is sorted by the sampling edges of its start, SFD
                                    and end: started after the reset, forwarded and counted
                                    CNT_RX_FRAMES; started inside it, neither forwarded nor
                                    counted; cut after its SFD, counted CNT_RX_CODE_ERR and
                                    never forwarded; cut with its SFD inside the reset,
                                    counted CNT_RX_CODE_ERR or nowhere; whole on the pins in
                                    the last 1,000 ns before it, forwarded and counted
                                    CNT_RX_FRAMES or counted CNT_RX_CODE_ERR. A transmit reset
                                    cuts exactly the frame on the pins and leaves them idle,
                                    a receive reset ends it with an error or lets it finish,
                                    no other frame is cut, LINK_STATUS is clear in a long
                                    reset and set within 3 us of the release, the port sends
                                    again, every frame sent whole matches the model, the
                                    counters of every port match the model, and the buffer
                                    empties
test-top-clock_start, -min          every port clock stopped and every port reset low from
                                    time zero through the first core reset, then each clock
                                    started at a drawn instant 0.2 to 20 us after it and each
                                    domain released 8 of its own cycles later: every port
                                    link up, and BE and RC frames both ways on every port
                                    matching the model
test-top-csr_sweep, -min            reads of every unit and of tables under their sweep from
                                    the first cycle after a core reset, answered OKAY with reset
                                    values inside half the register time-out, no fault record
test-top-drain_rc_be, -min          a 9,000-byte BE frame (2,000 on GMII) on the pins of XGMII
                                    port 0 and of GMII port 6, a second one behind it, and 30
                                    RC and BE frames from four ports waiting in three RC
                                    queues and two BE queues, when a transmit reset of one
                                    port cycle or of six core cycles hits: LINK_STATUS clear
                                    after the release and set again no sooner than 192 core
                                    cycles and within 3 us, only the frame on the pins cut,
                                    none of the 32 queued frames sent afterwards, CNT_DROP_DRAIN
                                    raised by exactly 32, and 16 frames of the same streams
                                    committed after the return each sent once in commit order
test-top-drain_tt, -min             two TT frames queued for each of 16 VLs of XGMII port 0
                                    and 8 VLs of GMII port 6, spread up to the highest VL
                                    number, across a transmit reset of one port cycle (port 0)
                                    or six core cycles (port 6): every queued frame drained and
                                    counted once, none sent in the windows after the return,
                                    and TT frames committed right after the return for the
                                    highest VL (first window, 3.5 us later), a low one and the
                                    last window's VL each launched in their windows this cycle
test-top-drain_repeat, -min         three, four and five transmit resets of one port cycle in
                                    a row on XGMII port 0, each return before a walk of the TT
                                    queues could end: TT, RC and BE frames queued at the first
                                    down drained and counted; a TT frame committed right after
                                    the last return sent in its window after three returns and
                                    drained (CNT_DROP_DRAIN) after four or five; RC and BE
                                    frames committed then sent in order; TT frames of two VLs
                                    committed 12 us after the return sent in their windows
test-top-drain_host                 27 TT, RC and BE frames from three ports waiting at port 8
                                    behind a held AXI4 write address channel, long after their
                                    rings fetched descriptors, when HOST_CTRL.ENABLE is cleared
                                    and set again by two writes: port 8 up again within 5 us,
                                    exactly the model's count of begun frames (the first eight
                                    that port 8 takes) completed into the next descriptors of
                                    their rings and counted CNT_TX_FRAMES, none of them behind a
                                    drained frame that port 8 surely took first and none out of
                                    that order within a ring, a buffer whose write address was
                                    offered filled by its frame, every other waiting frame
                                    drained and counted CNT_DROP_DRAIN, and 18 frames of the same
                                    streams committed right after the return, while the write
                                    channel stays held 1 to 4 us more, each written once, in
                                    order, into the descriptors after those
=================================== ==========================================================

``scripts/pcap_check.py`` decodes the capture of every port with tshark after
each top-level test and fails if a frame cannot be decoded or if the count
differs from the scoreboard.

The synchronization tests run in the test network (``dv/net``), which joins
three chips in a line by XGMII cables, SW0 to SW1 (500 ns) and SW1 to SW2
(37 ns). Five end systems act as sync masters, two on SW0 (5 and 230 ns), one
on SW1 (120 ns) and two on SW2 (480 and 60 ns). SW1 is the compression master
and the other switches are clients. Every chip and every end system runs on
its own oscillator, between -97 and +99 ppm and drifting sinusoidally by 2 to
3 ppm with periods of 0.65 to 1.2 ms. The chips are built with NUM_CELLS 256,
NUM_VLS 64, BE_TABLE_SETS 16, SCHED_DEPTH 16, and with learning, the host port
and RC policing left out. Every used port has two sync windows per 20 us
cycle, and MAX_TX_DELAY, ACC_WINDOW and COMP_DELAY are 4,000, 1,000 and 5,000
ns.

The end-system model implements the master role of the specification from
its own clock, and its rate correction adds 1/8 of each offset divided by
the cycle to its rate. ``scripts/sync_loop_model.py`` is a cycle model of the same network
(oscillators, gains, cables, launch and timestamp errors) without the RTL.
For the rule of section 9.3, and with ``--rule bias`` for a compression
master that slews by its midpoint less a bias estimate, it prints the range
of the mean rate, the largest spread and the count of rates at their limit,
with and without 20 ns short cable-delay registers, and it exits with an
error when a limit of test-precision is broken. In every test, every sync frame on a cable between or
out of the switches is checked against its VL's types and master index, and
every forwarded sync frame's transparent clock is checked against the cable
delay and the residence measured on the pins, within 6 ns. The tests are
listed in the table below. They run one at a time through ``make test-net``
and are not part of ``make test``. ``NET_CI_TESTS`` lists the three runs
short enough for CI (``test-net-sync_regs``, ``test-net-listen_phase`` and
``test-net-residence_step``), and ``make test-net-ci`` runs them. Neither
target is part of ``make ci``. The network binary takes about 18 minutes to
build at -O1.

=========================== ==================================================================
Target                      Covers
=========================== ==================================================================
test-precision              cold start with the masters powered up across five cycles, then
                            local time of all eight nodes sampled once per cycle for 200
                            cycles; worst pairwise difference at most 100 ns, no
                            reintegration, and in every round the mean rate of the nodes
                            within +/-100 ppm of true time, no rate at its limit and the
                            drift of the mean local time against true time over the last
                            10 rounds within +/-100 ppm; results.txt of the run folder
                            gives per round the spread, every node's offset from the mean
                            and its rate against true time (RATE and oscillator), their
                            mean, the compression master's SYNC_BIAS and the drift;
                            PRECISION_ROUNDS=n sets the count of rounds
test-precision-short_cable  the same run with every CABLE_DELAY register 20 ns below the
                            real cable (0 for the 5 ns cable of ES0), which biases every
                            permanence point by 20 ns per hop; the same checks
test-net-sync_regs          SYNC_THRESH with a cold-start or integration threshold below 2,
                            SYNC_TIMERS with CS_WINDOW not above LISTEN_TIMEOUT and a k of 3
                            refused with SLVERR and the register kept; legal values taken
test-net-faulty_alone       one master sending CS frames every cycle, then IN frames every
                            cycle, then behaving correctly, alone: no CA or CP, no node in
                            TENTATIVE or SYNC
test-net-listen_phase       two masters powered up one cycle and 7 us apart meet in one
                            cold-start window and synchronize
test-net-k_short            k of 1 with two masters and k of 2 with four: the compression
                            master never reports itself synchronized and leaves RATE at 0
test-net-sync_frames        in a synchronized network, a CA, a CP with membership 0xFF, an IN
                            and a CS with another master index and a type of 5 on a master's
                            VL are dropped with FAULT_SYNC_PAYLOAD; an IN with a bad FCS counts
                            CNT_RX_FCS_ERR; a master's VL on another port is dropped with
                            FAULT_VL_PORT; no node reintegrates
test-net-cliques            a client and then the compression master stepped away by the
                            host rejoin the cluster within seven cycles without leaving SYNC
test-net-master_loss        every master silent: every switch leaves SYNC and counts
                            REINTEGRATIONS; the masters return and the network synchronizes
                            again within 100 ns
test-net-residence_step     a CS frame held behind a 9,216-byte BE frame on SW0 while the
                            host steps SW0 by +2,500, -3,700 and +1,200 ns leaves with its
                            residence time correct
test-net-ca_instant         cold start as in test-precision: the CA leaves the compression
                            master with its SFD at E + COMP_DELAY of its cycle, within 5 ns;
                            the masters' offsets from the CPs that follow go to results.txt
=========================== ==================================================================

The results of one run of each network target on seed 1 are listed in the
table below. The precision run and the test-net runs, three at a time, went
beside the CI run and the full-size and gate-level synthesis, which stretched
their wall times. The short-cable row comes from earlier RTL, because its run on the
present RTL was stopped at round 63 (worst difference 23.65 ns).

=========================== ================================================ ====== =======
Target                      Result                                           Checks Wall (s)
=========================== ================================================ ====== =======
test-precision              passes: worst pairwise difference 10.33 ns       7,639  15,849
                            (round 158 of 200, limit 100 ns), synchronized
                            after 7 integration cycles (149.4 us), mean rate
                            of the nodes +21.7 to +82.7 ppm against true
                            time, drift of the mean local time +14.9 to
                            +47.7 ppm, no rate at its limit, 1,615 forwarded
                            sync frames with a worst residence error of
                            4.57 ns
test-precision-short_cable  passes: worst difference 24.13 ns, mean rate     7,639  3,115
                            +14.1 to +77.2 ppm, SYNC_BIAS of the compression
                            master up to 51.2 ns
test-net-k_short            passes                                           1,154  5,708
test-net-faulty_alone       passes                                           708    3,807
test-net-cliques            passes                                           1,284  5,150
test-net-master_loss        passes                                           698    3,296
test-net-sync_frames        passes                                           682    1,176
test-net-residence_step     passes                                           394    1,276
test-net-ca_instant         passes                                           555    1,163
test-net-listen_phase       passes                                           421    543
test-net-sync_regs          passes                                           203    23
=========================== ================================================ ====== =======

Lint and elaboration run on the chip top with the shipped sizes, once with
every feature (``default`` in the target name) and once with all five
features left out (``min``). ``make lint`` runs the four lint targets and
``make elab`` the two elaboration targets, which are listed in the table
below.

================================== ===========================================================
Target                             Check
================================== ===========================================================
lint-verilator-default, -min       Verilator ``--lint-only -Wall``, with the waivers of
                                   ``lint/verilator_waivers.vlt``, each with its reason
lint-slang-default, -min           slang ``-Wextra -Werror``, with the waivers of
                                   ``lint/slang_waivers.f``, each with its reason
elab-default, -min                 Yosys with read_slang (``scripts/elab.tcl``): no latch, no
                                   combinational loop (``scc``), no undriven net and no
                                   multiply driven net (``check -assert``), and the reset
                                   of every unit of nk_top taken from the output of a flop
                                   of its stage alone
================================== ===========================================================

2.1 Targets on other seeds
--------------------------

The full load, drop and random mix tests also run on seed 2 (``-s2``) for
other draws. Each target in the table below runs its test on a seed whose
draws reach a case that seeds 1 and 2 miss, with the checks of that test. Any
other seed can be run by setting it on the command line (for example ``make
test-top-random_mix TOP_SEED=15``).

============================ ===== ========================================================
Target                       Seed  Case
============================ ===== ========================================================
test-common-ram-s11          11    The initial state starts the early address flops of the
                                   1-, 3,000- and 4,500-entry RAMs past their last entry.
test-top-smoke-s11           11    The initial state starts the sweep index of the host
                                   port queue past the one entry of its table RAM.
test-top-guard_margin-s12    12    The first BE frame of GMII port 7 reaches an empty queue
                                   whose head register already holds that frame's cell, so
                                   the guard band must judge it by its own length.
test-top-rc_long_gap-s14     14    A short RC frame reaches an empty queue just before a TT
                                   window in the first cycle of the schedule, and must be
                                   judged by its own length, not by the stale head length
                                   of that queue.
test-top-guard_step-min-s15  15    The same case for a 9,216-byte BE frame before a TT
                                   window of XGMII port 1, on the build without the five
                                   features.
test-top-sync_period-s3      3     The client spends 31 us in INTEGRATE before the write
                                   of 20,000 ns, at another point of the cycle than on seed
                                   1, and the shorter period is 15,000 ns, whose numbering
                                   is neither the old one nor a multiple of it.
test-top-step_load-s15       15    A step of +39,331 ns lands 229 ns before the start of a
                                   TT window, less than L_STEP, and the window's frame is
                                   committed after the step. The window must send no frame.
test-top-step_load-s17       17    A host step of -1 ns, whose low 16 ns bits are all ones,
                                   must move local time by -1 ns, and a TT frame whose SFD
                                   lies 5.1 ns after a step of -28,094 ns must be dropped
                                   as stale.
test-top-reset_phase-s3      3     Other resets, offsets, hold times and port clocks: the
                                   receive reset of port 5 is asserted 2 ps after a core
                                   edge and held 3 port cycles.
test-top-reset_phase-s5      5     A receive reset of GMII port 6 ends inside the preamble
                                   of a frame, which must be ignored and counted nowhere.
test-top-step_load-s20       20    A step of +14,825 ns passes the staging instants of five
                                   windows of every XGMII port, each of which sends its
                                   frame or leaves it for the VL's next window by the
                                   L_STEP rule of section 10.4 of the Interface
                                   Specification.
============================ ===== ========================================================

3 Mutants
=========

``dv/mutants/mutants.tsv`` holds the deliberate one-line faults (test bugs
planted on purpose) drawn across the unit RTL files, half in control logic,
each with its old and new text and the test that must catch it. A row leaves
the table only for ``dv/mutants/removed.tsv``, with its reason, when its fault
does not build or its line is gone. A row whose line has moved since the draw
is found by its text.

``make mutants`` runs every row, and ``make ci`` runs it after the tests. Each
row is a make target of its own (``make mutant-M05``), so ``make -j`` runs
rows side by side, and ``MUTANT_IDS`` selects rows (``make mutants
MUTANT_IDS="M05 M09"``). A row is applied to its own copy of the tree under
``build/mutants``, in which the row's test is built and run, and the report
then gives each row's verdict, test, build, CPU time and note, followed by
the wall time, the CPU time of the rows and the count of each outcome.

A row is judged only by a test that passes on the unmodified tree. Inside
``make ci`` that result comes from the same run. Alone, the target first runs
the rows' tests in the tree, one at a time, which also builds the objects
that the copies start from. The simulations of a copy write their logs line
by line, and the test is stopped at its first failed check, assertion or
watchdog line, because every such line also fails the test's own count. The
CPU time of a row covers every process of the row, from the copy to the
verdict. The outcomes of a row are listed in the table below.

=============== ===============================================================
Outcome         Meaning
=============== ===============================================================
killed          the test failed after its simulation ran, by a check (a
                ``FAIL`` line), an assertion, the testbench's cycle watchdog
                or its closing count, which the report names
survived        the test passed; the report gives the row's line and change
waived          a survivor listed with its reason in ``dv/mutants/waivers.tsv``
known issue     the row's test is listed in ``dv/known_issues.tsv``, so the
                row cannot be judged
not judged      the row's test fails on the unmodified tree
no build        Verilator rejected the copy's source
gone            the row's text is neither at its line nor once elsewhere in
                its file
timeout         no verdict within the wall-clock limit of 3,600 s per row,
                build included
no verdict      the simulation ended on a signal, the build failed without a
                Verilator error (for example in gcc), or the row left no
                result
=============== ===============================================================

The target fails on every row that is not killed, waived or gone, and when no
row could be judged. A build error, a crash and a time-out are never a kill.
The draw lints every fault on both shipped builds and moves a fault that does
not build to ``dv/mutants/removed.tsv`` before it enters the table, so a copy
that does not build fails the target with its error. A row that is gone is
reported and stays in the table until the next draw.

``make mutants-draw`` moves the rows that are gone, then draws lines with shuf
from a fixed seed until the table holds 30 live rows, half of them in control
logic. A line is drawn only outside assertion blocks and declarations, only
where its text is unique in its file, and only where one of the fixed
operators below changes it. The operator of each line is picked from those
that apply.

- swap ``==`` and ``!=``
- invert an ``if`` condition
- turn ``+ 1`` into ``- 1`` and back
- turn ``&&`` into ``||``, or ``||`` into ``&&`` (and the bitwise forms)
- drop the last term of a condition
- flip a one-bit constant
- tie a right-hand side to ``'0`` or ``'1``

Draws only ever add rows, and the table is committed before the new rows are
run. A row's test is changed only after a run of the row against the new test
killed it (``scripts/mutants.py run <id> --target <test> --status <file>``).

3.1 Builds of the copies
------------------------

A row runs on the build of its test. A unit test builds its own bench in the
copy. A top-level test runs on the chip build that ``TOP_CONFIG_<target>``
names (``make mutant-builds`` lists them), and a chip build that the tree
does not hold yet is built there once, before the rows.

In a copy, ``VERILATOR`` names ``scripts/mutants.py verilate``, which runs
Verilator without its build step on one thread and compares the generated C++
with that of the same build folder in the tree. Every object whose C++ file
and included files are unchanged is copied from the tree, so only the files
that hold the changed logic are compiled. Changed C++ above 4 MB, which only
the chip model reaches, is compiled at ``-O0``, because gcc takes about four
times as long at ``-O1`` and the run to the first failure is short.

Every file of the chip model includes its class header, and a one-line fault
changes that header, so the copy is compiled against the header of the tree's
build. A member that the fault removed stays as unused storage, a member that
it added is made static and defined in a file of its own
(``<class>__Mutant__Slow.cpp``), and a member to which the tree's build gives
another type is renamed in the copy's C++. The class layout thus stays that of
the tree's build, so the copied objects still fit. A static member is the same
storage as a member here, because the testbench holds exactly one model. A
header that changed in any other way, generated makefiles that differ, or a
build folder that the tree does not hold make the copy compile the whole
model with the build's own flags. The copies share the tree's compiler cache.

3.2 Results
-----------

In the CI run of section 9.2, ``make mutants`` judged all 30 live rows. 28
were killed, and M09 and M21 survived as waived, so the target passed, and no
row compiled the whole chip model. The verdict of each row
in the last run of the whole table is given in the notes of the mutant table
(``dv/mutants/README.md``).

3.3 Settled rows
----------------

The rows below name a test other than the one drawn for their unit, each
after a run of the row against that test killed it.

====== ========================== ==============================================
Row    Test                       Reason
====== ========================== ==============================================
M08,   test-nk_csr                the register block's own unit test
M10,
M47
M12,   test-top-smoke             sends frames through the transmit MAC, and is
M24                               far shorter than test-top-full_load
M20    test-top-drops             sends a GMII code error, which
                                  test-top-full_load does not
M23    test-top-mac_tx_short      the fault counts every word that enters the
                                  transmit prefetch as an end of frame, and the
                                  test steps that count through every value
M40    test-top-sched_readback    the fault reads every schedule entry as zero
M45    test-top-rc_long_gap       the fault makes the longest gap of a bank
                                  shorter than the long RC frames need
====== ========================== ==============================================

M35 keeps its drawn test. It makes the cycle tracker of nk_sync start at the
current cycle after a restart, which of the runs of ``test-nk_sync`` only
``late_close`` shows.

Three rows were shown harmless and left the table with their proofs. M25
resets the receive lane view to lane 4, but every frame start writes the view
before any chunk uses it, and ``make formal-equiv`` proves the outputs equal.
M29 changes the reset value of a read flag that the register state machine of
nk_ingress ignores in the first cycle after a reset, which ``make
formal-equiv`` also proves. M44 leaves out the pointer write of an append to
an empty free list, and ``make formal-buffer-tail`` shows it harmless within
a bound of 20 cycles only.

Two survivors are waived, each with its reason in ``dv/mutants/waivers.tsv``.
M09 turns the round robin of the ingress lookup requests into a fixed order,
which the specification leaves free. M21 changes only the start flag of the
overflow marker of a full receive crossing, which does not fill in operation
because the ingress never holds its ready low on a network port. Neither is
proved, and M21 would need a proof across both clocks.

4 Coverage
==========

``make coverage`` measures line and branch coverage of the RTL and the cover
points of section 4.1. The shared top-level binaries are built with
Verilator's ``--coverage-line`` and ``--coverage-user``, so every top-level
test run writes its own data file (``build/coverage/dat``). The testbench ends
a run through the C library ``exit``, which the coverage build wraps so that
the data is written first. The unit testbenches of ``rtl/common``, nk_buffer,
nk_queue, nk_lookup and nk_sync are built with the same counters, and each of
their test runs writes its own data file too, so no test is run twice. The
benches of nk_sched and nk_csr, ``test-regs``, the two benches without the
chip (``test-top-loop`` and ``test-top-axi_loop``) and the network targets add
no data. The counters change the random stimulus of some unit benches against
a build without them (the nk_buffer runs count other numbers of checks), so
the mutant copies build the same way as the tests.

Coverage comes from the test runs themselves, because separate coverage
runs would repeat every top-level test. The times of section 9.2 therefore
include the counters. The cold files of the coverage build, which hold the
set-up of the coverage points, are compiled unoptimized, because gcc spent
over twenty minutes on one of them at ``-O1``.

``scripts/coverage.py`` merges the data with ``verilator_coverage``, writes
annotated sources and an lcov file to ``build/coverage``, and prints a table
of lines and branches hit per unit. A line is hit when any coverage point on
it is hit in any instance. A branch is one outcome of an ``if``, ``else``,
``case`` item or conditional operator. The target fails when lines or
branches of the whole RTL are below 90%, when a cover point is never hit or
when a test run left no data. Code is left out only through
``dv/coverage/exclusions.tsv``, in which each file or line range carries its
reason. It is empty. The coverage figures are given in the results table of
the README.

4.1 Cover points
----------------

The cover points below are SVA cover properties in ``dv/coverage/nk_cover.sv``,
bound to every instance of the module named. They watch module ports only,
except c_head_wait, which watches the wait of a frame start in nk_host_rx.

===================== ================ =============================================
Cover point           Module           Case
===================== ================ =============================================
c_swap                nk_sched_port    a swap takes effect
c_swap_offset_zero    nk_sched_port    a window starts in the first nanosecond of
                                       the cycle that a swap begins
c_step_held           nk_time          a step is requested while a timed frame is
                                       staged
c_slew_staged         nk_time          a slew starts while a timed frame is staged
c_step                nk_time          a step is applied
c_hold                nk_egress_guard  a waiting head is held back by a window
c_hold_long           nk_egress_guard  a head of 9,000 bytes or more is held back
c_drop                nk_egress_guard  a head longer than the longest gap is dropped
c_link_down_in_frame  nk_egress        the link goes down in the middle of a frame
c_link_down_staged    nk_egress        the link goes down with a timed frame staged
c_step_staged         nk_egress        a step arrives with a timed frame staged
c_window_drop         nk_ingress       a TT frame falls outside its window
c_police_drop         nk_ingress       an RC frame is policed
c_enq_deq             nk_queue         an enqueue and a dequeue in one cycle
c_refuse              nk_queue         a TT frame is refused by its queue limit
c_all_nonempty        nk_queue         every regular queue of a port holds a frame
c_release_contention  nk_buf_refcnt    two or more ports offer a release at once
c_release_adjacent    nk_buf_refcnt    releases are taken in adjacent cycles
c_ecc_corrected       nk_buf_read      a single-bit error is corrected
c_ecc_double          nk_buf_read      a double-bit error is found
c_integrate           nk_sync_fsm      INTEGRATE
c_coldstart           nk_sync_fsm      COLDSTART
c_tentative           nk_sync_fsm      TENTATIVE
c_sync                nk_sync_fsm      SYNC
c_reintegration       nk_sync_fsm      a node leaves SYNC and reintegrates
c_step_in_sync        nk_sync_fsm      a step while synchronized
c_reads_full          nk_hostport      eight DMA reads outstanding
c_read_error          nk_hostport      a read answered SLVERR or DECERR
c_write_error         nk_hostport      a write answered SLVERR or DECERR
c_head_wait           nk_host_rx       a frame start waits for its ring head or
                                       its descriptor
===================== ================ =============================================

5 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs of ``formal/`` at reduced sizes,
prints one line per proof with its kind, depth and time, and ends with a
count. A proof that fails, errors or ends undecided counts as failed. Yosys
reads the RTL with its assertion blocks (``FORMAL`` defined), so most
properties are the concurrent assertions at the end of the unit, which the
unit and top-level tests also run in Verilator with ``--assert``. Each
harness in ``formal/`` drives the unit, states the environment as
assumptions, and adds the invariants that an induction needs. The nk_buffer
properties live in its harness only. Verilator runs the buffer's own
ownership and conservation checks (section 5 of the Interface Specification)
in ``nk_buf_free`` and ``nk_buf_refcnt`` instead.

An equivalence proof of a mutant row compares two copies of the unit, one of
them built from the row's file with the fault applied and the module renamed,
which ``scripts/mutants.py apply`` writes to ``build/formal/mutants``
(``make formal-mutants``, which ``make formal`` runs first). Both
copies take the same inputs, and the proof shows that every output agrees.
``make formal-equiv`` runs these proofs alone, and ``make formal`` runs them
with the others. ``make formal-buffer-tail`` runs the two nk_buffer_tail
tasks alone.

A property that follows one element picks it through a free input in a
proof and through a local LFSR in simulation, and counts the elements ahead
of it. It is then checked at the output exactly when every element ahead of
it has left, which shows order and that nothing is lost or duplicated. The
proofs are listed in the table below. Unbounded proofs are by k-induction
(smtbmc with yices). Bounded proofs use abc bmc3 from reset and hold for
every input sequence up to the depth given, in core cycles.

============= =============================================== ========= ===== ====== =======================
Unit          Property                                        Kind      Depth Result make formal line
============= =============================================== ========= ===== ====== =======================
nk_async_fifo tracked word leaves in order, none lost or      unbounded       pass   nk_async_fifo
              duplicated; no push when full, no pop when
              empty; pointers and Gray codes; read data
              stable while stalled; both clocks free, either
              reset at any time (4 x 4 bits)
nk_sync_pulse every pulse delivered once within three         unbounded       pass   nk_sync_pulse_port
              destination edges of leaving the source, or
              dropped by a destination reset, a pulse sent
              while the destination settles held until it
              runs, no pulse from nothing, output low while
              the destination is held, either reset at any
              time, the source seeing the destination reset
              through its reset synchronizer (port sources)
nk_sync_pulse the same with the source seeing the             unbounded       pass   nk_sync_pulse_core
              destination reset as a free signal of its own
              clock, on time, late or never (the launch
              crossing)
nk_queue      register-held queues: tracked frame in order,   bounded   14    pass   nk_queue_register
              count equals the reference and never wraps
nk_queue      TT queues: tracked frame in order at peek and   bounded   14    pass   nk_queue_tt
              pop, count in every response, refusal exactly
              as the VL limit gives
nk_queue      both kinds together                             bounded   13    pass   nk_queue_mixed
nk_queue      port 8, one TT queue without limit              bounded   14    pass   nk_queue_host
nk_buffer     each cell in exactly one place (free list,      bounded   24    pass   nk_buffer
              prefetch, held), counts agree, a freed chain
              holds only cells in use and ends at its tail,
              FREE_CELLS plus USED equals NUM_CELLS, a frame
              is freed once and within 8 cycles of its last
              release
nk_sync_mid   midpoint and its validity against a counting    bounded   18    pass   nk_sync_mid_close
              reference, from any sorted collection of up to
              five frames, k from 0 to 2
nk_sync_mid   entries sorted, a valid prefix and never        bounded   14    pass   nk_sync_mid_insert
              overfilled, inserting from reset, no result
              after a flush at any time
nk_mac        XGMII front end and packer against their copy   unbounded       pass   nk_mac_rx_equiv
              with mutant M25 (lane view reset to lane 4):
              the same crossing writes, SFD events, refusals
              and fault outputs for any pins, crossing
              readiness and core reset
nk_vl_stats   nk_ingress without statistics beside a second   unbounded       pass   nk_vl_stats_eq
              statistics block with the read flag reset to 1
              (mutant M29): the blocks' outputs agree except
              while the register state machine is outside
              CSR_WAIT, where the read-data flag is ignored
nk_buffer     at an append to the empty free list, the cell   bounded   20    pass   nk_buffer_tail_prove
              popped last has no successor linked; until the
              design writes its pointer, such a cell gets no
              successor and stands on the list only as its
              tail, so no pop follows its pointer
nk_buffer     the checks above are not vacuous: an append to  cover     20    pass   nk_buffer_tail_reach
              the empty list, its cell taken by a writer and
              that cell freed again are each reached
============= =============================================== ========= ===== ====== =======================

The sizes are NUM_VLS 2 and NUM_CELLS 4 for nk_queue (port 0 and port 8),
with traffic in one RC, one BE and the sync queue because the register-held
queues are alike. nk_buffer has NUM_CELLS 8, two writing ports with frames of
one or two cells, and two ports that take and release frames. Cell data is
zero and nothing is read, so the proof covers the cell bookkeeping only.
The nk_sync_mid close task starts from a state that the inserts can reach,
not from reset, and its steps are sign-extended from 8 bits, which keeps
every order and sign. The unit forms the mean at 2^-16 ns and rounds down,
which the later rounding to the ns cannot tell from the exact mean.

The bounds are short. An nk_queue run holds at most four frames at once,
and an nk_buffer run frees its first frame after about 21 cycles, so the
free list never runs empty there.

The nk_buffer_tail tasks run the same harness with NUM_CELLS 4 and its
TAIL_PROOF checks. Four cells fit in the prefetch queue, so the list is
empty from the end of the sweep and every free appends to an empty list.
The covers are reached at 13, 15 and 19 cycles, so the bound of 20 covers
an append to the empty list, its cell taken by a writer and that cell freed
again, but not a longer life of the cell. An unbounded run (abc pdr) did not
finish in 20 minutes. The checks show that the pointer write which an
append to an empty list leaves out (mutant M44) would be dead: it would go
to a cell that is the last of its frame or whose successor is linked later,
and a chain walk follows a pointer only from a cell with a successor, while
nk_egress_fetch ignores the pointer read with the last cell of a frame.

The environment rules each harness assumes are listed below.

=============== ==================================================================
Harness         Assumptions
=============== ==================================================================
nk_async_fifo   both resets low in the first step; the write clock is the running
                clock (the transmit crossings), so the receive crossings' order
                of sides is covered by test-common only
nk_sync_pulse   each reset a flop of its own clock, both low at first, and in the
                core task the source's view of the destination reset low at first;
                a pulse only after the last one was delivered
nk_queue        a head cell not enqueued again before this port dequeued, popped
                or refused it; a dequeue only of a ready queue; one TT request
                open at a time; a pop names the head of the last response
nk_buffer       cells held until taken, sof and eof in order, class and mask
                fixed within a frame; quotas fixed and within NUM_CELLS; a
                release only of a frame committed to the port, held until taken
                (nk_buffer_tail as well)
nk_sync_mid     SYNC_K fixed
nk_mac_rx_equiv reset in the first step; registers without a reset start equal in
                both copies, as they would in one chip
nk_vl_stats_eq  reset in the first step; every input of nk_ingress free
=============== ==================================================================

The nk_vl_stats_eq proof reads the RTL as synthesis does, without its
assertion blocks, so the cell FIFOs of nk_ingress map to register file
macros, which the proof replaces by a model that reads zero. Their data is
outside the properties.

6 Protocol model
================

``make model`` checks the synchronization startup and clique protocol
(``model/nk_sync_startup.m``) with rumur, and checks that each of the three
limits it found is needed by running a variant of the model that breaks the
limit and must fail. The rules and limits are in the specification's
synchronization section. ``make model`` runs outside CI. It found no error
in the 264 states of the model, and each of the three variants failed with
the violation expected of it (4 passed, 0 failed, 8 s of CPU).

7 Planned tests
===============

No test is planned. The case of a CA or CP on a master's VL, or a payload
whose master index disagrees with its VL, is checked at the pins of a running
network by test-net-sync_frames (section 2), which runs outside ``make
test``.

8 Synthesis
===========

``make synth`` synthesizes the full-size default build for ASAP7 through the
OpenROAD flow (``syn/config.mk``, Yosys with the slang front end) and times
the netlist before placement at the slow corner (``syn/sta.tcl``). Arrays
over 4,096 bits are tiles of the platform's fakeram and fakeregfile macros.
Technology mapping runs one kept module at a time (``SYNTH_HIERARCHICAL``,
with modules under 20,000 gate equivalents flattened into their parent),
because ABC on the flat core did not finish in 84 minutes.

Before placement no net is buffered, so the RAM wrappers drive their tiles
from register copies. Each copy of an address, write enable or write data
bit serves at most 32 tile pins, each row has its own enable flop, and the
one-hot read select has one copy per 32 output bits. The cell banks, the
descriptor, next-pointer and reference count RAMs take their controls a cycle
early (``EARLY_CTRL`` and ``EARLY_READ``), so the copies add no latency.
The copies carry the keep attribute, which ``syn/keep_copies.tcl`` moves onto
their flops so that Yosys does not merge them. A one-bit copy is a flop of
its own, because wreduce cuts a vector of identical bits to one bit whatever
its attributes.

The core reset paths are timed like any other path. The report gives the
recovery and removal checks from ``i_core_rst_n`` to the clear pins of the
stage flops of nk_top, and the paths from each stage flop into its unit or
from the handshake stage to its nine pins, in a section of their own
(``reset_paths.txt``), and a unit alone gives the paths from its
``i_rst_n``. The report fails when nk_top has no stage flop or when either
path is not timed. The summary also gives the number of timed paths from
``i_core_rst_n`` to a chip output, and ``reset_paths.txt`` lists any. The exceptions that remain on the reset ports are given
with their reasons in ``syn/constraint.sdc``.

``make synth-unit SYNTH_UNIT=<module>`` synthesizes one unit alone in the
same flow, at its layout size of ``syn/units.mk``, mapped flat, with its ``i_clk`` at the core period and the port
delays of the chip pins (``syn/constraint.sdc``, which also constrains nk_mac's
port clocks), and writes the same report to ``build/synth_<module>``.

The report (``build/synth/summary.txt``) gives the cell, flop and memory
macro counts, the worst setup and hold slack of each clock, the ten worst
core clock endpoints and the worst path through the time base adder
(``u_time`` low and high halves and the carry between them) with its slack.
Where the host port is present, it also gives the worst setup slack of the
paths from the read pointers of the descriptor ring FIFOs and of the paths
into the ring FIFO counts and in-flight counts, with both paths in
``ring_pointer_path.txt`` and ``ring_count_path.txt``. It also gives the
worst recovery and removal slack from the pin into the stage flops, the worst
setup and hold slack from the stage flops into their units and to the
handshake pins, and the number of timed paths from ``i_core_rst_n`` to a chip
output.

The front-end passes, not only ABC, set the run time, and most of the flop
bits that they handle would be the arrays of ``nk_fifo`` and the crossing
FIFOs of ``nk_async_fifo``, each under the 4,096-bit macro threshold. FIFOs
of 1,024 bits or more are therefore held in fakeregfile macros.

The full-size ``make synth`` of this tree meets every clock before placement,
with no failing endpoint. The worst core path has +275.30 ps, from
``i_axi_bvalid`` into the write-back FIFO of the host port's receive side,
and the worst from inside the core +280.24 ps, from a schedule bank macro into
the gap scan of port 0. The time base adder has +642.0 ps, the host
descriptor ring paths +602.08 ps from the FIFO read pointers and +314.48 ps
into the counts, and every port clock +1,978.08 ps or more. No timed path
runs from ``i_core_rst_n`` to a chip output. The core reset meets from the pin
into the stage flops (recovery +1,007.21 ps, removal +55.09 ps), from the
stage flops into the units and pins (+314.48 ps setup, +42.23 ps hold) and
from the handshake stage to its nine pins (+839.38 ps, +145.09 ps). The worst
core hold slack is -2.28 ps, a flop driving the write data of a register-file
macro directly at the fast corner with ideal clocks, which is left to the
hold repair after clock tree synthesis. The run took 3 hours 33 minutes of
wall time and 8.1 GB on a machine shared with the CI run, the gate-level
synthesis and the network runs. The netlist holds 1,550,595 cells, 257,496
flops and 5,184 macros.

The table below divides the netlist of the last run before the unit reset
stages (1,497,441 cells, 247,670 flops and 5,184 macros) among the units, as
the flow's hierarchy gives it. It has not been made for this tree. Each row
counts every instance of the unit. nk_time and the top-level logic of
nk_hostport are flattened into nk_top.

==================================== ========= ======== ======
Unit                                 Cells     Flops    Macros
==================================== ========= ======== ======
nk_egress (9)                          542,501   90,815    128
nk_sched (8 ports)                     189,742   28,078  1,024
nk_mac (8)                             185,185   33,218    192
nk_ingress                             122,997   23,542    231
nk_buffer                               94,465   10,423  1,920
nk_csr                                  83,363   14,439      2
nk_top with nk_time and nk_hostport     79,654   13,874      0
nk_host_tx, nk_host_rx, nk_host_desc    68,710   11,492     33
nk_queue (9)                            50,397    7,796  1,408
nk_sync                                 42,875    6,898      4
nk_lookup                               37,552    7,095    242
Total                                1,497,441  247,670  5,184
==================================== ========= ======== ======

8.1 Gate-level test
-------------------

``make gate`` synthesizes the top at the smallest sizes at which every array
that is a macro at full size is still a macro (NUM_CELLS 2,048, NUM_VLS 128,
BE_TABLE_SETS 16, SCHED_DEPTH 64, selected by ``NK_REDUCED=1`` in
``syn/config.mk``) and runs a directed test on the netlist. ``make
gate-synth`` takes the front end of the OpenROAD flow at these sizes (its
canonical RTLIL, read by slang with the register copies of
``syn/keep_copies.tcl`` kept), so the netlist holds the same RTL, parameters
and ASAP7 cells as the flow's synthesis. ``syn/gate_synth.tcl`` then runs the
flow's coarse and fine passes on the flattened top and maps the flops with
dfflibmap, and ``syn/gate_map.tcl`` maps the logic to the slow-corner
libraries with ABC, the flow's excluded cells, tie cells and buffers. The
memory macros stay black boxes, and the FIFOs are built as in the product,
in flops below 1,024 bits. The front end holds 1,005 macros. The netlist
holds 981, because the flat map removes 24 macro columns whose read data no
logic uses (the third column of the buffer's descriptor RAM and one column of
each network port's transmit FIFO).

Two steps differ from the flow's synth step, because that step did not end
at these sizes. The top is mapped flat, because the front end makes a module
of each of the 1,839 instances and the flow starts ABC once per kept module.
ABC makes one mapping pass without choices (``strash; dretime; map``),
because the flow's area script needed 9.8 GB on the flat top. The netlist is
therefore not the one the flow would time, and its cell count is no figure
of area.

8.1.1 Simulation netlist
~~~~~~~~~~~~~~~~~~~~~~~~

The netlist is simulated in Icarus Verilog. ``scripts/gate_sim_netlist.py``
writes a copy of it in which every combinational cell instance is replaced
by one continuous assignment of its output function, taken from the
``function`` attribute of the cell in the slow-corner liberty files, which
gives it as a sum of products. An assignment gives a known output only where
its known inputs decide the function, so it never hides an unknown value.
Flops and macros stay instances. The PDK's models could not be used, because
the Icarus compiler needs about twice the memory for a cell instance as for
an assignment. With assignments the compile of the netlist needs 8.9 GB.

The compiler's time also grows with the square of the number of loads on one
net. With the core clock on one net of about 211,000 loads, it had not ended
after 7 CPU-minutes, and a synthetic netlist of 40,000 flops took 143 s on one
clock net against 2 s with the clock split. The script therefore drives the
flops of a clock through copies of 1,024 loads each (199 copies of
``i_core_clk``). Every copy is a zero-delay assignment, which a clock edge
passes before any nonblocking update of a flop or macro model.

``make gate-sim-check`` maps a small top of one 40-bit FIFO and one
asynchronous FIFO (``dv/gate/nk_gate_check_top.sv``) in the same way, runs the
script on it with clock copies of 50 flops, and proves the two netlists
equivalent with Yosys (``equiv_simple``, ``equiv_induct``), with each cell of
the original netlist taken from its liberty function. The proof was seen to
fail when one AND of the inlined netlist was changed to an OR.

The flops are modelled in ``dv/gate/nk_gate_seq_cells.v`` with the function of
the PDK tables. A low SETN wins over a low RESETN, and an unknown SETN or
RESETN that is not low makes the output unknown. The memory macros are
modelled in ``dv/gate/nk_gate_macros.v``. A read returns X while the macro is
disabled, after a write, and for the row written on the same edge, so the
netlist shows whether it ever uses such a value. An unknown write enable or
address makes the whole contents X. The run has zero delay. No register of
the design has an initial value, so every flop and macro row starts at X.

8.1.2 Test
~~~~~~~~~~

The testbench (``dv/gate/nk_gate_tb.sv``) is compiled once with the
simulation netlist (``make gate-sim``) and run twice.
``make gate-x`` runs it with ``+x_only``, which ends the run after 1,000 core
cycles of the X check below. ``make gate-traffic`` runs the whole test, with
the X check kept on until the end. ``make gate`` runs both.

The port domains leave reset first and the core 32 core cycles later. The
testbench then sets up the tables, one TT window on port 1 and the RC rings
of the host port, and sends the frames listed in the table below. Its host
memory answers DMA bursts in the order of their address handshakes.

===== ===== ============= ======================= ============================
Frame Class VL or DA      Ingress                 Egress
===== ===== ============= ======================= ============================
0     TT    VL 0x010      port 0 (XGMII)          port 1, in its window
1     RC    VL 0x020      port 0                  port 2
2     BE    broadcast     port 0                  ports 3 and 6 (VLAN 1)
3     BE    unknown DA    port 6 (GMII)           ports 0 and 3 (VLAN 1)
4     RC    VL 0x031      port 0                  host, RC receive ring
5     RC    VL 0x030      host, RC transmit ring  port 4
===== ===== ============= ======================= ============================

The checks are listed in the table below. Expected frames, lengths and
counts come from the frames the testbench built and the tables it wrote.

===================== ==============================================================
Check                 Rule
===================== ==============================================================
Known outputs         From 4 core cycles after the core reset is released, at every
                      falling edge of their clock, the AXI-Lite handshakes and
                      responses, the AXI valid and ready pins, o_irq, the XGMII TXC
                      lanes and the GMII TX_EN and TX_ER pins are never X or Z.
Frames                Each network port sends exactly the frames whose egress set
                      holds it, each once and byte for byte with its FCS.
TT launch             The first word of frame 0 leaves within 36.4 +/- 4.1 ns of
                      the window start, as read through the local time.
Host receive          Frame 4 lies in the posted buffer without its FCS, the bytes
                      around it keep their fill, and the descriptor holds its
                      length, DONE, ingress port 0 and its VL. CONS reaches 1.
Host transmit         CONS of the transmit ring reaches 1, and frame 5 leaves port
                      4 with its FCS added.
DMA bursts            INCR bursts of 16-byte beats inside the host page, none
                      across 4 KiB, and WLAST on the last beat only.
Counters              CNT_RX_FRAMES of ports 0, 6 and 8, CNT_TX_FRAMES of ports 1
                      to 4 and 8.
Watchdog              The test ends within 40,000 core cycles.
===================== ==============================================================

``make gate-rtl`` runs the same testbench on the RTL at the same sizes in
Verilator, which checks the testbench itself, and ``make gate-rtl-macros``
runs it on the RTL with every RAM wrapper tiled into the macro models, as in
the netlist. Their registers start at
random values, so RTL assertions reported in the first 200 ns are ignored,
because the RAM wrapper's read-address check fires on random state in reset.

``make gate-vl`` builds the simulation netlist in Verilator for a faster
traffic run. Its registers start at random values, so it cannot check X, and
it is left out of ``make gate`` because it does not build within the 9 GB
address-space cap (GATE_VL_LIMIT).

8.1.3 Results
~~~~~~~~~~~~~

The results of the runs are listed in the table below. The X check was also
run on a copy of the netlist of an earlier tree whose o_axil_bvalid flop
takes its own output as D, and so is never reset. That ``+x_only`` run failed with 999 errors, the
first at 141.7 ns.

=========================== ===========================================================
Run                         Result
=========================== ===========================================================
``make gate-synth``         1,565,279 cells, of which 226,857 flops (226,261 DFFHQx4
                            and 596 DFFASRHQNx1) and 981 macros (559
                            fakeregfile_32x46, 278 fakeregfile_128x64 and 144
                            fakeram7_256x32). The generic passes took 35 min 25 s
                            (2,442 CPU-s, 7.2 GB) and the mapping 9 min 48 s (585
                            CPU-s, 6.5 GB). ``check`` found no problem.
Simulation netlist          52 s. The Icarus compile took 32 min 30 s and 9.5 GB.
``make gate-x``             PASS, every control output known for 1,000 core cycles
                            out of reset. 11 min 40 s (343 CPU-s), 3.4 GB.
``make gate-traffic``       PASS, 9,850 core cycles (16.4 us), every check of the table
                            above, TT first word at 14,179.2 ns (allowed 14,169.7 to
                            14,188.9 ns). 72 min 31 s (2,230 CPU-s), 3.4 GB.
``make gate-sim-check``     Equivalence proven, 2,323 of 2,323 points.
``make gate-rtl``           PASS, 9,850 core cycles (16.4 us), 5.6 CPU-s of simulation.
``make gate-rtl-macros``    PASS, 9,846 core cycles, 1.5 CPU-s of simulation, 2 min 24
                            s with the build (0.9 GB).
``make gate-vl``            Not built. Verilator failed at the 9 GB address-space cap
                            (GATE_VL_LIMIT, 8.95 GB resident) after 1 min 18 s, before
                            writing any C++. The traffic is therefore checked in Icarus.
=========================== ===========================================================

The rows of ``make gate-sim-check``, ``make gate-rtl`` and ``make
gate-rtl-macros`` and the register counts below were measured on earlier RTL
and have not been repeated.

At elaboration the registers of the reduced top held 241,088 bits, of which
45,756 were FIFO arrays, and the RAM arrays of 4,096 bits or less, which stay
in flops, held another 53,721 bits. Of the register bits, the nine egress and
queue ports held 110,537, the eight MACs 33,746, the ingress 26,449 and the
schedules 22,975. The reduced sizes do not shrink these.

8.2 Layout
----------

``make pnr`` takes each layout of ``syn/units.mk`` through the OpenROAD flow
to the routed design, from one configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``), and ``make pnr-<layout>`` runs one.
``make pnr-report`` (``scripts/pnr_report.py``) then writes one row per
layout from the flow's time report, the routed summary of
``syn/pnr_report.tcl`` (extracted parasitics, both corners) and the router's
DRC report. A layout meets its targets when every signal net is routed, no
DRC violation is left, and the worst setup and hold slack are not negative at
either corner. A layout whose flow failed or whose figures are missing is
reported as failed. The figures are given in the layout table of the README.

Each unit is laid out at a size at which every array that is a macro at full
size is still a macro, so that no layout holds flops in place of a macro of
the product. A unit still over the 40,000-cell layout size there is laid out
as sub-units. The rest of a unit is its top with its other layouts as black
boxes, whose pins become pins of the rest. The statistics counters of
nk_csr are one such layout, split again into the counters of one port
(nk_csr_stats_port) and their rest. nk_egress and nk_sched are laid
out for port 0 (XGMII) with the parameters that the chip gives that port. The
layouts of each unit are listed in the table below.

============ ============================== ============================================
Unit         Size                           Layouts
============ ============================== ============================================
nk_mac       full size, one XGMII and one   nk_mac_xgmii, nk_mac_gmii
             GMII port
nk_ingress   NUM_VLS 128                    nk_ingress_port, nk_ingress_rest
nk_lookup    NUM_VLS 64, BE_TABLE_SETS 16   nk_lookup
nk_buffer    NUM_CELLS 2,048                nk_buf_write, nk_buffer_rest
nk_queue     NUM_VLS 128, NUM_CELLS 256     nk_queue
nk_egress    NUM_VLS 128, port 0            nk_egress_guard, nk_egress_tt,
                                            nk_egress_rest
nk_sched     SCHED_DEPTH 64, port 0         nk_sched_port, nk_sched_rest
nk_time      full size                      nk_time
nk_sync      full size                      nk_sync
nk_hostport  full size                      nk_host_tx, nk_host_rx, nk_host_desc,
                                            nk_hostport_rest
nk_csr       full size                      nk_csr_stats_port, nk_csr_stats_rest,
                                            nk_csr_rest
============ ============================== ============================================

The pin-heavy layouts place their pins two tracks apart on M4 to M7, because
the clock pin of nk_sync left metal spacing violations with its neighbours
one track apart. nk_lookup, nk_buffer_rest, nk_egress_tt and nk_egress_rest
keep 12 um channels between their macros.

The reset ports reach the asynchronous clear pins of the reset synchronizers
in their own and in other clock domains. ``syn/constraint.sdc`` cuts the
recovery and removal checks of these paths, because the release is resampled
by two flops of the receiving clock. Without the cut, the 2,560 ps port delay
of a PHY reset is counted against the 1,667 ps crossing bound into core_clk.
nk_mac alone then missed recovery by 1,063 ps before placement (``make
synth-unit SYNTH_UNIT=nk_mac``, with no exception on the reset ports) and by
977 ps in the floorplan report of its layout. With the cut, its worst path is
the core clock path of +140.18 ps, and the recovery checks from synchronizer
outputs stay timed (+1,426.84 ps).

The pins of a unit that meet a neighbour's core logic are timed from the
clock pin of one flop of the unit's own clock tree, because the neighbour
hangs on the same tree. Timed from the ideal edge of ``i_clk``, every input
that reaches a flop or macro directly fails hold by the insertion delay once
the tree is built. Pins that are pins of the chip keep the ideal edge of the
whole-chip constraints.

9 Continuous integration
========================

``make ci`` runs lint, elab and formal, every test target of ``make test``,
and then coverage and mutants, which read the results of the others.
``scripts/run_targets.sh`` first builds the shared simulation binaries
(``make prebuild``). Lint, elab and formal use none of them, so they run
beside the prebuild, two at a time. The tests then run ``NK_JOBS`` at a time
(the number of cores that the run may use if unset), the longest first
(``CI_FIRST`` in the Makefile), so that no long target is left running alone
at the end. Every target runs even after another has failed, and the last
line of the output is the count. A target named in ``dv/known_issues.tsv``
still runs, and its failure is reported apart from the count.

Each target leaves ``build/results/ci/<target>.result``, which holds its
verdict, wall time, CPU time (user and system of every process under it)
and the peak resident memory of its largest process. The summary gives the
CPU time of the whole run. ``make mutants`` gives the CPU time of each row
and of all rows.

9.1 Builds
----------

The chip testbench has the four builds below. The Make variable
``TOP_CONFIG_<target>`` names the build of each top-level target.

=========== ======================================== ==============================
Build       Parameters                               Tests
=========== ======================================== ==============================
default     shipped sizes                            every test without ``-min``
min         shipped sizes, five features left out    every ``-min`` test
reduced     NUM_CELLS 4,096, NUM_VLS 2,048           test-top-random_mix-reduced
reduced-min as reduced, five features left out       none yet
=========== ======================================== ==============================

Every run starts with the free list linked one cell per core cycle, which
takes 27 us of simulated time at 16,384 cells. A buffer of 4,096 cells is
linked in the same 4,096 cycles in which the VLAN table is cleared, so
smaller BE or schedule tables would not start any sooner, and the reduced
builds keep them at full size. They halve NUM_VLS, because nk_queue copies
the count of every TT queue for its assertions at every edge. Every VL that
the tests send frames on is below 0x800, so the tests run on them with
their VL numbers and schedule entries unchanged. A test moves to a
reduced build, through the lists of its fragment, once it passes there with
the same checks. A short test saves about 8 CPU seconds there
(``test-top-smoke`` took 19 CPU seconds against 27), while a top-level build
costs about 700, so a reduced build pays only where it replaces a full-size
one. The ``-min`` tests would pay once all of them run on reduced-min and the
min build is no longer needed. Tests whose point is load or the size of the
buffer (test-dispatch, full_load, sustained, random_mix on seed 1, regmap)
stay on the default build in any case. The random mix also runs on the
reduced build, because its load fills the RC and BE quotas of a 4,096-cell
buffer and so checks the predicted quota drops.

The model's longest functions spent 70% of their gcc time in the alias
walk, whose cost grows with the square of a function's length. The
top-level builds cap its queries (``TOP_CFLAGS``). The unit benches with
coverage (section 4) are built once, with the counters, and their test runs
give both the verdict and the coverage data. Their C++ is compiled
unoptimized, except for nk_sync, because gcc took far longer on each bench
than its runs did at ``-O1``. The benches of nk_sched and nk_csr are built
without counters, with the flags of their own fragments.

9.2 Measured times
------------------

``make ci`` counts 142 targets: ``lint``, ``elab`` and ``formal``, 14 unit
targets, 123 top-level targets, ``coverage`` and ``mutants``. One run of
``.ci/run`` on a fresh clone on eight cores, beside the full-size synthesis,
the gate-level synthesis and five network runs, which loaded the machine to
about twice its cores, took 147 minutes of wall time and 644 CPU-minutes,
with the prebuild at 945 s (3,503 CPU-s), the formal proofs at 1,153 CPU-s
and the mutant rows at 18.1 minutes (94.8 CPU-minutes). The run before, on
the previous tree beside lighter loads, took 58 minutes and 326
CPU-minutes. No run held to two cores (``taskset -c 0,1``) has been made on
the present targets.

A top-level run costs about the same at any table size, because every core
and port clock edge evaluates the whole chip model, copies the sampled values
of its assertions and counts coverage. A top-level run also takes at least
about 20 s of CPU, because the chip initializes its free list before the
first frame. A mutant row whose fault changes the chip model compiles only the
C++ files that the fault touches (section 3.1), so most of its CPU time goes
to Verilating the model (about 35 s) and to the test up to its first failure.
