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
                      into the core, timed launch.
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
nk_lookup          nk_ingress       Verdicts in request order, with the VL entry of a
                                    critical frame.
nk_ingress         nk_lookup        Learning requests after a frame's good end.
nk_ingress         nk_buffer        Cells of 64 bytes with the frame's verdict, one cell
                                    every second cycle over all ports.
nk_buffer          nk_queue (all)   One commit per cycle at most, with the final egress
                                    mask.
nk_egress          nk_buffer        Cell read requests, one cell every second cycle over
                                    all ports, and one release per frame and port.
nk_sched           nk_egress        Next windows of the port, with look-ahead across the
                                    cycle boundary.
nk_sched           nk_ingress       Cycle start and active bank of each port's current
                                    and previous cycle.
nk_egress          nk_mac           Untimed and timed word streams and the launch pulse.
nk_ingress         nk_sync          Records of received sync frames with both SFD
                                    timestamps and the payload fields.
nk_sync            nk_time          Rate, offset and step commands.
nk_time            every unit       Local time and monotonic count, one registered value.
nk_csr             every unit       Register and table requests, one outstanding per
                                    unit, and the configuration held in nk_csr.
every unit         nk_csr           Counter events per port, fault records, init done.
================== ================ ===================================================

4 Clocks and crossings
======================

The core runs at 600 MHz, and the AXI4-Lite slave and the AXI4 master run on
the core clock. Each network port has a receive clock and a transmit clock at
156.25 MHz (XGMII) or 125 MHz (GMII). Frames cross in asynchronous FIFOs of
256-bit words. Each port has one receive FIFO and two transmit FIFOs, so a
timed frame waiting for its launch never blocks untimed traffic. The SFD event
and the launch event cross as toggles. Every clock domain has its own reset,
and a port domain in reset is link down to the core.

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
Queue table         9 x 4,112 x about 32         1R1W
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

6 Shared state
==============

Every table that is read, changed and written back is served by one
serialized pipeline that compares each access with the writes still in
flight and forwards the newest value. Host accesses and background sweeps
enter the same pipeline. This holds for the reference counts, the free list,
the queue tables, the BE table, the RC policing state and the per-VL
statistics, so two updates of one entry in adjacent cycles both take effect.

The frame descriptor holds one timestamp. For a sync frame it is the
monotonic SFD timestamp, from which the egress computes the residence time,
and for every other frame it is the local SFD timestamp, against which TT
staleness is judged.
