.. ==========================================================================
.. architecture.rst : Nickeline-TTE units and their connections
.. ==========================================================================

===========================
Nickeline-TTE Architecture
===========================

1 Design
========

Nickeline-TTE stores every frame in one shared buffer of 64-byte cells and
forwards it from there. Frames enter through eight MACs and the host port,
are classified against the virtual-link, VLAN and BE tables, are written to
the buffer, and are committed to the queues of every egress port that takes
them. Each egress port then sends its frames in the order set by its
schedule, its traffic classes and its guard band. A single time base, kept in
step with the network by the synchronization unit, is read by every unit
that stamps, checks or dispatches frames.

The data path is shown below. Port 8 is the host port, which takes the place
of a MAC.

::

   XGMII/GMII ---> nk_mac RX ---> nk_ingress ---> nk_buffer ---> commit
                     |  SFD time      |   ^         write          |
                     v                v   | verdict                v
                  nk_time <------ nk_lookup                    nk_queue (x9)
                     ^                                             |
                     |                                             v
                  nk_sync <--- sync frame records            nk_egress (x9) <--- nk_sched (x8)
                     |                                        |    ^
                     +---- generated sync frames ------------>|    | cell read,
                                                              v    | release
   XGMII/GMII <--- nk_mac TX <--------------------------------+  nk_buffer

   AXI4 master <--> nk_hostport (port 8)
   AXI4-Lite   <--> nk_csr ---> register and table port of every unit, o_irq

2 Units
=======

The units and their instance counts are listed in the table below.

=========== ========= =========================================================
Unit        Instances Function
=========== ========= =========================================================
nk_mac      8         XGMII or GMII framing and FCS, SFD timestamps, crossing
                      into the core, timed launch, XGMII link fault signalling.
nk_ingress  1         Header parse for all nine ports, acceptance windows, RC
                      policing, per-VL statistics, cell packing.
nk_lookup   1         VL table, VLAN table, BE table with learning and aging,
                      host BE commands.
nk_buffer   1         Cell memory with SECDED, free list, cell chains,
                      descriptors, reference counts, quotas, backlog limits,
                      commit, read and write arbitration.
nk_queue    9         TT, RC, BE and sync queues of one egress port.
nk_egress   9         Frame choice, guard band, cell fetch, launch, release,
                      link-down drain.
nk_sched    8         Two schedule banks per network port, cycle tracking,
                      swap, look-ahead.
nk_time     1         Local time and monotonic count, rate, slew and step.
nk_sync     1         Compression master and client roles, midpoint,
                      startup and clique rules.
nk_hostport 1         Descriptor rings in host memory over the AXI4 master.
nk_csr      1         AXI4-Lite slave, global and per-port registers,
                      counters, fault log, interrupt.
=========== ========= =========================================================

The RAMs, crossing FIFOs and synchronizers of every unit are instances of the
wrappers in rtl/common. No unit holds a memory array or crossing flops of its
own.

3 Connections
=============

What passes between the units is listed in the table below. Every transfer is
in the core clock domain unless the table says otherwise.

================== ================ ===================================================
From               To               Content
================== ================ ===================================================
nk_mac             nk_ingress       256-bit frame words with end status, and the local
                                    and monotonic SFD timestamps on the first word.
nk_ingress         nk_lookup        One classification request per frame, at most one
                                    every second cycle.
nk_lookup          nk_ingress       Verdicts in request order for each port, with the
                                    VL entry of a critical frame.
nk_ingress         nk_lookup        Learning requests after a frame's good end.
nk_ingress         nk_buffer        Cells of 64 bytes with the frame's verdict, one cell
                                    every second cycle over all ports.
nk_buffer          nk_queue (all)   One commit per cycle at most, with the final egress
                                    mask.
nk_egress          nk_buffer        Cell read requests, one cell every second cycle over
                                    all ports, and one release per frame and port.
nk_sched           nk_egress        Windows of the port in start order, with look-ahead
                                    across the cycle boundary, the longest gap of the
                                    active bank and the TT dispatch state.
nk_sched           nk_ingress       Cycle start and active bank of each port's current
                                    and previous cycle.
nk_egress          nk_mac           Untimed and timed word streams and the launch pulse.
nk_ingress         nk_sync          Records of received sync frames with both SFD
                                    timestamps and the payload fields.
nk_sync            nk_time          Rate, offset and step commands.
nk_time            every unit       Local time and monotonic count, one registered value.
nk_time            nk_sched         The step strobe one cycle ahead of the stepped time.
nk_time            nk_mac           Deviation of the local time and monotonic increments
                                    from nominal, which scales the receive timestamp
                                    compensation, and the step strobe and size, which
                                    are taken off a timestamp sampled after the step.
nk_csr             every unit       Register and table requests, one outstanding per
                                    unit, and the configuration held in nk_csr.
every unit         nk_csr           Counter events per port, fault records, init done.
================== ================ ===================================================

3.1 Schedule to egress
----------------------

nk_sched is one unit with a scheduler per network port and one register
port. Each scheduler offers its port's windows, TT and sync alike, in start
order as one stream (o_win_valid, o_win, i_win_take). The head window is
offered as soon as it is known, which may be a whole cycle ahead, so that
the egress can use its start as T_next for the guard band. The egress takes
the head window once local time reaches its start minus L_TT, and a window
is taken at most once. Windows of cycles skipped after a step are never
offered. A window whose start has already passed when it is taken is not
sent, and its queue is left as it is. Each window carries its absolute start
in local time, the cycle length of its bank, its length, its VL and its
SYNC bit. The scheduler also gives the longest gap of its active bank
(o_max_gap, all ones for a bank without a usable entry), o_running and
o_tt_active (running and either synchronized or CTRL.FREE_RUN).

A head window that has not been taken can be withdrawn, or replaced by one
with a later start, without a take. This happens in the cycle that shows a
stepped time, when the schedule stops, when a swap that takes effect at the
boundary before its start is requested, and when the cycle it belongs to
ends before it is taken. nk_time announces each step a cycle ahead
(o_step_next), so the scheduler withdraws its head from a flop in the cycle
that shows the stepped time and in the next, and the egress takes no window
across the step. A withdrawn head leaves the stream for at least one cycle
before another is offered, because the egress forms its take from registers a
cycle ahead and checks only that the head is still offered. The swap rule
keeps every withdrawn window at least T_LOOKAHEAD + W_max after the request,
so no frame admitted against it can reach the window that replaces it. After
a step the reached cycle is walked from the last entry that has started, so a
window whose start has passed can be offered. The walk drops every window at
or before a floor. At a forward step the floor is the latest local time
reached before it, and the windows taken ahead of the step are offered again,
because the egress drops them. At a backward step the floor is the later of
that mark and the start of the last window taken, because the egress keeps
the windows it has taken and the schedule must not offer them twice. The
mark follows local time a cycle late, so in the cycle of the step it holds
the time of the cycle that announced it. After a backward step it stays put
until local time passes it again, found from a compare in halves.
The scheduler also tells the egress when its stream head is current
(o_win_known), that is when it shows the next window or the walk has found
none through the look-ahead cycle. From a step until the head has been
current for five cycles, the egress chooses no untimed frame, because during
the catch-up no window is offered and every head would pass.

Each scheduler holds each bank in a 1R1W RAM of its own. The walk
(nk_sched_walk) reads one entry per core cycle into a four-entry queue, skips
the entries out of order as it takes them from the queue, and keeps the next
two windows in the output register and one stage behind it. It walks at most
one cycle ahead of the current one. Register reads of the table take the
RAM read port for one cycle. The gap scanner (nk_sched_gap) reads a bank
again after every write to it, one entry per cycle, and holds the longest gap
of each bank and whether its offsets rise from entry to entry. Writes reach
only a bank that the walk does not read, and a start or swap waits for the
scans, so the walk and the scanner never share a RAM.

The register port of nk_sched strobes one scheduler per access. The
scheduler registers the access, acts on it in the next cycle and answers from
the register, in the cycle that the register port spends before its answer
anyway. The scheduler itself refuses a table write to a bank in use, and
drops a start or swap strobed while a scan of its port runs, which the
register port then strobes again. The register port registers the order
fault acknowledge. No path therefore runs through gates alone from an input
of a scheduler to an output, or from a scheduler output through the register
port back to a scheduler input.

The cycle start is tracked with split 32-bit adds and compares. A catch-up
measures the distance from a reference cycle start to local time in halves.
A distance of two cycles or more goes to a restoring division
(nk_sched_div), one quotient bit per core cycle. The 13 leading bits of the
64-bit distance lie below the shortest cycle, so 51 steps give the quotient
and remainder of any distance. The reference start becomes the measured time
less the remainder, the count moves by the quotient, and the distance is
measured again. A single cycle, or a boundary passed during the division, is
walked on the shadow copies in one core cycle. The catch-up ends within 64
core cycles of the step.

Once the cycle is found, a binary search (nk_sched_seek) finds the last
entry at or before the later of the floor and the measured local time, both
relative to the cycle start, and the walk is loaded there. The search decides
one index bit per step from the top, with a RAM read and a registered
compare in three core cycles, so a bank of 4,096 entries takes 12 steps and
the first window leaves the walk about 110 core cycles after the step at
worst. The search shares the walk's read port and yields to register reads.
A bank whose offsets do not rise is walked from entry 0, because the order
rule would then skip entries that a search could not see.

The egress keeps every taken window until its end. A TT window stages the
head of its VL queue at once and launches it at the window start. The wire
is reserved from the window start to its end whether or not a frame was
staged, so the wire-free instant F is moved to the window end when the
window starts. A staged timed frame holds untimed frames off only through
its launch instant, which is T_next while it waits, and moves F when it is
launched. The TT queue sweep (nk_egress_sweep) drains the TT queues while
dispatch is inactive and serves the host port's TT queue, and the timed
gate (nk_egress_gate) drops stale TT frames and patches the transparent
clock of forwarded sync frames. A port holding a staged timed frame raises
o_staged, and the OR over all ports holds clock steps in nk_time.

The egress tells its queue when the port is open, which is while its link is
up (o_rq_open), and for the TT queues also while TT dispatch is active
(o_tt_open). Both are registered once, so they change in the cycle in which
the commit sees the change. For each RC, BE and sync queue nk_queue counts
the old frames, which follow the queue's count while the port is closed and
fall with each dequeue once it is open, and the selection drains an old head
ahead of any choice. A TT queue entry also holds its fresh count, the frames
at its tail committed in the current opening, and the two-bit number of that
opening. The opening advances at each rise of o_tt_open, each enqueue carries
the opening of its commit, and every access moves the entry to the current
opening, so an entry untouched since an earlier opening has no fresh frame.
Peeks and pops answer with the old count, the count less the fresh frames.
After each opening the sweep reads every TT queue once more from the eighth
cycle and pops only old frames, and a TT window pops the old heads of its
queue before it stages one. Because an entry tells apart four openings, the
egress keeps its TT queues closed at the fourth opening since the sweep last
read every queue, until the sweep has read them all. A frame already chosen
when the link goes down, in the pick register of nk_egress_select or at the
sweep's output to the host port's fetch, is released as drained.

nk_time also shows a pending step and its D to every egress port
(o_step_pend, o_step_pend_ns). For a forward step each guard band adds D to
its check and, eight cycles after it first sees the request, compares F_U
with local time and F_U + D with T_next. The port raises o_step_clear while
its wire is clear, and nk_time applies the step only while every port is
clear and none is staged. nk_time waits three cycles after each new forward
request, so that no port shows a clear taken against the previous D.

The untimed frame choice (nk_egress_select) waits until the cell fetch
(nk_egress_fetch) is idle, that is until every word of the frame before has
been passed to the MAC. The MAC then holds the rest of that frame, which
covers the choice and the read of the next frame's first cells. The head of
each class's winner is muxed on its own, and the class is picked after these
muxes. The step strobe blocks every fit bit in its cycle. It reaches the
choice apart from the fit bits and is applied at the pick registers, where
it replaces the choice by the one made when no head fits.

The flow maps adders as ripple carry, so the egress keeps every sum and
compare of local time within 32 bits and one stage. Compares of local time
pick the high half's sign by the borrow of the low half (carry select). The
wire time and margin of each queue head take four stages
(nk_egress_margin), which fit within the cycles that a new head waits to
settle anyway. The timed path sums the SFD base, local time minus the
monotonic count, the stale limit and the launch instants in 32-bit halves,
and the residence patch keeps its four terms in carry-save form until its
last stage. Window starts and timed launches move F a cycle after they
happen, and the wire counts as reserved in that cycle. A chosen frame moves F
three cycles after its dequeue, inside the choice hold of eight cycles,
because the guard band registers the choice before it adds the wire time.
Each held instant that has passed is moved up to local time, because the
instants are kept modulo 2^32 ns.

The timed path (nk_egress_tt) meets the port's shared read, release and TT
request ports through two-entry FIFOs whose ready comes from their counts, so
each of its requests and releases leaves a cycle later, and no combinational
path runs between the timed path and those ports. The guard band learns of a
staged frame once its first word waits at the gate with its stale verdict,
which is never later than the frame's launch entry.

3.2 Acceptance windows
----------------------

Each scheduler gives the ingress its current cycle start and bank and its
previous cycle start and bank (nk_sched_cyc_t), updated as each cycle
starts. The ingress selects the cycle that contains the SFD timestamp and
checks the VL's window for that cycle's bank without a divide.

3.3 Synchronization
-------------------

The ingress passes every sync frame that passed its VL and payload checks
and ended good to nk_sync as one record (nk_sync_rec_t) with its payload
fields, transparent clock as received, and local and monotonic SFD
timestamps, whatever its egress mask. nk_sync adds the ingress port's
CABLE_DELAY itself. It drives the rate, offset and step commands of nk_time
(nk_time_cmd_t), SYNC_STATUS state and SYNCED, and offers each frame it
generates (nk_sync_gen_t, with its launch instant) to the egress of every
port in SYNC_PORTS at once, holding it until every one of them has taken
it. Each valid bit of nk_time_cmd_t is a command of one
cycle, which nk_time registers before it decodes it. The step is a signed
delta in ns, the offset replaces the remaining slew, and the rate replaces
RATE. Only a client sends rate commands, and
the CM's oscillator is the rate reference of the network. The CM subtracts
its bias estimate from the midpoint before it rounds the CP launch and its
own slew, and updates the estimate eight core cycles after each decision,
once both have been latched with the old value. Every add of that path,
like the others of nk_sync_fsm, is split into 32-bit halves with a
registered carry. nk_time answers a step with i_step_valid
and the delta in the cycle in which local time moves, which may be many
cycles after the request, and nk_sync derives its cycle again from there.
The egress builds the 64-byte frame from these fields, CT_MARKER and the VL,
stages it in the timed FIFO and launches it at the given instant.

nk_sync_cycle derives the cycle by a restoring division of local time by
SYNC_PERIOD, one quotient bit per core cycle, backs off two cycles and then
walks forward past the closes that already lie behind, closing none of them.
Every close records the start instant of the next collection in 64-bit local
time together with its number. A walk that meets a collection starting
before that instant moves straight to the recorded collection, so a step
back of any size neither closes a collection twice nor walks through the
cycles it crossed. The walk makes at most three moves, which keeps a restart
within 100 core cycles. The tracker pauses four core cycles after every move
for the close instant to settle, so the 64-bit compare with the record is
registered in 32-bit halves. A change of SYNC_PERIOD clears the record.

The egress patches the transparent clock of a forwarded sync frame as its
first word passes to the timed FIFO. It adds the ingress port's CABLE_DELAY
and the residence time, the monotonic count at the SFD out minus the
monotonic SFD timestamp in the frame descriptor.

3.4 Host port
-------------

nk_hostport presents host frames to the ingress as port 8 on the receive
stream of a network port, with the local time and monotonic count of entry
in the receive timestamps. It takes port 8's untimed transmit stream, with
the frame's class, ingress port, VL and timestamp (nk_host_meta_t) beside
the first word of each frame. It tells the port 8 egress from a flop which
receive rings take frames (o_ring_ok, ring 0 for TT and sync, 1 for RC, 2
for BE). The port 8 egress releases a frame whose ring takes none, counts
CNT_DROP_HOST_RING, and does not count CNT_TX_FRAMES, which the host port
counts at write-back together with the TX byte count. A frame that it passes
on waits at its first word in nk_host_rx until its ring shows a descriptor.

A frame for a receive ring takes its descriptor from a copy of the ring head
registered a cycle earlier, and the pop of a receive descriptor is registered
too. This keeps the read of the descriptor FIFO out of the pop, beat and count
logic. The copy is stale for two cycles after its ring's descriptor is taken
and for one cycle after the ring's descriptor FIFO was empty, and a frame that
would start meanwhile waits at its first word. Frames of one ring that follow
each other closely therefore take up to two extra cycles each.

A receive ring takes frames while it is active and PROD differs from the next
descriptor that a frame will take. nk_host_rx counts that index itself from
its own pops, because the descriptor FIFO of nk_host_desc is empty while a
fetch is outstanding and is flushed while the ring waits to resync. The index
is loaded with CONS while the ring drains after a stop, and in every cycle in
which no frame of the ring lies between its pop and its write-back answer, so
it also follows a SIZE write. The flag is registered, so the egress sees a
change a cycle late. A frame that it sends to a ring that has just stopped or
run out is released at its first word in nk_host_rx, and a register write that
lets a ring take frames is answered on AXI4-Lite two cycles after the register
changes, a cycle after the flag has followed. The same flag decides at the
first word whether a frame with no descriptor shown waits or is released.

nk_host_rx lets at most eight frames hold a descriptor, from the first word
of each to its write-back answer or its release, so that no more than eight
frames complete after port 8 goes link down. nk_host_rx registers
HOST_CTRL.ENABLE once, as the egress does, and a word that it holds while the
enable is seen clear marks its frame as cut. While the port 8 egress ends the
frames of a link down, it sets the error bit of every word that it passes,
not only of the last, so a frame whose first word carries an error is cut as
well. A cut frame takes no descriptor and waits for none. It is released and
counted CNT_DROP_DRAIN on nk_hostport's own counter events, unless the egress
has ended it with an error and counted it.

An AXI error stops its ring through a registered stop pulse, and the
ring's drain and resync flags in nk_host_desc follow the pulse a cycle
later. The pulse itself therefore counts as stopped in the ring's head
valid and drain, so that no answer taken in the cycle after the error
advances CONS and no frame starts on the ring in that cycle. Each of
nk_host_tx, nk_host_rx and nk_host_desc folds its own pulses into what it
reads from the rings. nk_host_desc also takes a copy of the transmit and
receive pulses straight from their flops for its fetch choice and flags.

The ring heads reach nk_host_tx late in the cycle, so its frame start
cannot go back to nk_host_desc in the same cycle. nk_host_desc pops a
transmit descriptor itself instead, by the ring order of nk_host_tx and
from that unit's ready to start a frame, which comes from flops. Frame
reads yield to descriptor fetches on the read address channel, and
nk_host_tx does so itself, from a copy of the fetch request flop of
nk_host_desc.

4 Clocks and crossings
======================

The core runs at 600 MHz, and the AXI4-Lite slave and the AXI4 master run on
the core clock. Each network port has a receive clock and a transmit clock at
156.25 MHz (XGMII) or 125 MHz (GMII). Frames cross in asynchronous FIFOs of
256-bit words. Each port has one receive FIFO and two transmit FIFOs, so a
timed frame waiting for its launch never blocks untimed traffic. The SFD event
and the launch event cross as toggles. Every clock domain has its own reset,
and a port domain in reset is link down to the core. The core reset reaches
each unit through a stage of its own in nk_top (nk_reset_stage), a flop that
the pin clears at once and that is set at the first core clock edge at which
the pin is high. The stage output falls at once, and the unit takes the
reset at the next core edge, or at the one after when the pin falls just
before an edge. The unit is released one core cycle after the pin. The
release is timed from the pin into the flop as its recovery and removal
checks, and from the flop into its unit within one core cycle. The handshake
pins of both AXI interfaces and the interrupt are held low by one more stage,
whose path to the pins is timed like any output. No timed path runs from the
reset pin to an output pin, because the timer does not follow the clear of a
stage flop.

The core clock is the one clock known to run, so each crossing FIFO has a
running side on the core and a free side on the port. The running side takes
the port reset through a two-flop synchronizer of the core clock and holds
itself until it sees the reset end. The first cycle of the hold clears the
free side through a reset synchronizer of the port clock with asynchronous
assertion, so a port with a stopped clock is cleared as well, and a port
pointer is never cleared while the core still reads it. A port reset too
short for the synchronizer is seen through a pend flag of the free side,
which keeps that side closed until the clear arrives. The core logic of the MAC (receive
delivery, link state) takes the port resets only from the running sides'
alive outputs, which fall one core cycle ahead of their ready and valid. On
a core reset the transmit framing and line coder, and the receive packer,
are held in reset together with the port sides of the crossings.

The pulse crossings from a port into the core (SFD, refusal, fault starts,
frame ends) take the core reset alone on their core side. The port side sees
the core reset through a reset synchronizer of the port clock, drops any
event raised while it sees the core in reset and clears its toggle then. The
core side stays held until the port side has seen the reset end, plus two
cycles for metastable settling, so the clear never comes out as an event. A
port reset clears only an event that still waits at the port side for the
core side to run, and never moves the toggle, so an event already sent is
delivered whatever the port reset does. The launch crossing from the core is
held in reset with the timed transmit crossing. Its core side sees a
transmit reset only as that crossing's core-side alive output, and its port
side takes that output and the crossing's port-side alive output with
asynchronous assertion. A launch sent before the core sees the reset is
dropped in the hold or delivered once.

The receive front end raises the SFD toggle straight from its pin registers,
in the cycle after they hold the SFD, and the SFD and refusal crossings take
the core reset alone on their port side too. A frame whose SFD the pin
registers took before a receive reset therefore always reaches the core as
an SFD event, even when the reset clears the front end at the next edge. The core side
holds a count of the frames whose SFD event has arrived and whose first word
it has not yet taken. When the receive crossing's alive output falls, those
frames and any SFD event that arrives during the hold are counted as cut,
one CNT_RX_CODE_ERR event per cycle, and the timestamps captured for them are
flushed with the timestamp queue.

The core side of the MAC samples local time when the SFD toggle arrives,
about 7 to 11 ns after the SFD instant by port type and lane, and
subtracts the mean crossing delay. A step that nk_time applies in that
interval has already moved the sample, so the MAC keeps a short history of
the step strobe and takes the step size off in the same subtract stages.
nk_time keeps steps 16 core cycles apart, so a single registered size is
enough.

The MAC counts the frames that it sends. The end of each frame on the
transmit pins, good or cut, crosses back to the core as a toggle of its
stream, and the core side of the MAC holds the length of every frame whose
last word it has taken and whose end has not yet been reported. A transmit
reset does not reach the core side of these crossings, so the end of a frame
that left the pins before the reset is still reported. When the link
goes down it waits 192 core cycles for the reports still on their way, counts
the frames left as drained, and only then lets the core see the link up
again. The egress counts only the frames that it drops itself, so the MAC and
the egress can count CNT_DROP_DRAIN in one cycle, and the counters of nk_csr
take one event vector from the core units and one from the port's MAC or the
host port, and add both.

5 Memories
==========

The memories of the full-size build are listed in the table below. Each is a
wrapper instance, mapped to SRAM macros in layout when it is over 4,096
bits.

=================== ============================ ==========
Memory              Organization                 Ports
=================== ============================ ==========
Cell data           2 banks of 16,384 x 288      Single
Next pointer        16,384 x 14                  1R1W
Frame descriptor    16,384 x about 96            1R1W
Reference count     16,384 x 4                   1R1W
Queue next-frame    9 x 16,384 x 14              1R1W
Queue table         9 x 4,112 x about 52         1R1W
VL table            4,096 x about 160            1R1W
RC policing state   4,096 x 64                   1R1W
BE table            2,048 x 4 x about 72         1R1W
VLAN membership     4,096 x 9                    1R1W
Schedules           8 x 2 x 4,096 x about 64     1R1W
Per-VL statistics   4,096 x 3 x 32               1R1W
=================== ============================ ==========

The two cell data banks hold word 0 and word 1 of every cell. The writer and
the reader swap banks every cycle, so a two-cycle cell write and a two-cycle
cell read never meet on one bank.

The writer checks a cell's quota in an odd cycle and registers the outcome.
The cell is popped from the prefetch queue and counted in its class in the
next cycle, and its word 1 and then its word 0 are written in the two cycles
after that. The bank controls and the pop therefore come from flops of the
writer, and the class state for the next check counts the pop.

A FIFO of 1,024 bits or more and at least four words keeps its words in
fakeregfile macros (``nk_ram_2clk``), which have separate read and write
clocks. The macro is read on every edge at the read pointer after that
cycle's pop, so its output is the head word. A FIFO behaves at its ports
exactly as one held in flops. In ``nk_fifo`` a word pushed into a FIFO that
is empty after the pop is shown for its first cycle from a bypass register,
because the macro reads it on the edge that writes it. In ``nk_async_fifo``
a word is written on the edge that moves the write pointer, at least one
read period before the synchronized pointer shows it, so no bypass is
needed. The crossing FIFOs of every port, the egress transmit FIFOs, the
ingress header and word FIFOs and the host port's staging FIFOs are held
this way. Smaller FIFOs stay in flops.

6 Shared state
==============

Every table that is read, changed and written back is served by one
serialized pipeline that compares each access with the writes still in
flight and forwards the newest value. Host accesses and background sweeps
enter the same pipeline. This holds for the reference counts, the free list,
the queue tables, the BE table, the RC policing state and the per-VL
statistics, so two updates of one entry in adjacent cycles both take effect.

Learning requests wait in a queue of 16 in front of the BE pipeline. nk_lookup
counts per port the requests not yet written. A classification request of a
port with a count above 0 leaves the lookup pipeline in its address cycle and
waits in a hold register of its port, while the requests of other ports go
on. Once its port's count has fallen to 0 it is put back into the next
request slot, which then takes no new request, and when several wait the
lowest port goes first. The
lookup of a port's next frame therefore reads the table after the write of
its previous frame's request, and its verdict may come after the verdicts of
later requests of other ports. The ingress keeps at most one request of each
port in flight, so one hold register per port is enough.

The ingress chooses among the classification requests of its port parsers in
round robin and registers the grant, so that no path runs from one parser's
request to another parser's grant. The lookup request leaves and the grant
reaches the parser in the cycle after the choice. The parser still raises its
request in that cycle, so it is left out of that cycle's choice. Retirements
after a good end are chosen by fixed priority in the same way. The policing
update, the learning request and the sync record of a retirement are issued
from the cycle of the choice, and the parser is released a cycle later,
before it can raise its next request.

The lookup pipeline takes a request in an odd cycle and registers it. The VL,
VLAN and BE table addresses are taken from that register in the next cycle
into the register copies of the RAM wrappers (the early-read form), the
tables are read a cycle later, and the verdict leaves six cycles after the
request was taken. Host reads of the VL and VLAN tables use the other cycles,
so the address select is the cycle phase, and the host address is decoded
into registers a cycle before its table access.

nk_csr ends a unit access that is not answered within 65,536 core cycles with
SLVERR and a fault record, and keeps the unit from further requests until the
answer it owes has come and been dropped.

The frame descriptor holds one timestamp. For a sync frame it is the
monotonic SFD timestamp, from which the egress computes the residence time,
and for every other frame it is the local SFD timestamp, against which TT
staleness is judged.
