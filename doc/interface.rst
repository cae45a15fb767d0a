.. ==========================================================================
.. interface.rst : Nickeline-TTE interface specification
.. ==========================================================================

=====================================
Nickeline-TTE Interface Specification
=====================================

1 Design
========

Nickeline-TTE is a store-and-forward Ethernet switch with eight network
ports and one host port. Every port can carry time-triggered (TT),
rate-constrained (RC) and best-effort (BE) traffic on the same wire. Frames
are written as 64-byte cells into one shared buffer, committed to the queues
of their egress ports, and sent by a per-port scheduler that follows a
double-buffered time-triggered schedule. A local time base, held in
agreement with the rest of the network by the synchronization protocol of
section 9, stamps received frames, checks TT acceptance windows and drives
the schedules.

Ports 0 to 7 are the network ports, each on 64-bit SDR XGMII or on GMII.
Port 8 is the host port. It receives and sends frames through descriptor
rings in host memory over an AXI4 master, and is otherwise handled like a
network port. Registers are reached through one AXI4-Lite slave, and one
level interrupt is provided.

1.1 Performance
---------------

The chip meets the targets listed in the table below. The test conditions are
part of each target.

=================== ========================================================
Quantity            Target
=================== ========================================================
TT dispatch         The first word of every TT frame is on the pins within
                    one port clock (6.4 ns on XGMII, 8 ns on GMII) of its
                    scheduled time plus T_FIX, over 10,000 TT frames with
                    every port under full BE and RC load.
Precision           The worst pairwise difference of local time over 200
                    rounds after integration is 100 ns or less, in a network
                    of three switches in a line and five end systems, with
                    oscillators up to +/-100 ppm apart and drifting, cable
                    delays from 5 to 500 ns and a 20 us integration cycle.
Critical traffic    No TT or RC frame is lost and no TT window is violated
                    under any BE overload.
BE throughput       BE runs at line rate with no loss when no egress port is
                    oversubscribed.
Buffer bandwidth    153.6 Gb/s each way, enough for eight 10G ports and the
                    host port at 10 Gb/s, also with frames that just spill
                    into a second cell.
=================== ========================================================

1.2 Conventions
---------------

Byte 0 of a frame is the first destination address (DA) byte on the wire. The
DA as a 48-bit value is {byte 0, byte 1, ..., byte 5}, and byte 0 is
DA[47:40]. Multi-byte fields inside frames are big-endian. Registers are 32
bits wide and little-endian on the AXI4-Lite bus.

The frame length L of a frame is its length from the first DA byte to the last
FCS byte. A stored frame has no preamble, SFD or FCS and holds L - 4 bytes.
The wire time of a frame is the time of its preamble and SFD (8 bytes), its L
bytes and the largest inter-packet gap of the port (15 bytes on XGMII, 12
bytes on GMII), at 0.8 ns per byte on XGMII and 8 ns per byte on GMII.

Times are given in nanoseconds (ns). Local time is 64 bits of ns and 32 bits
of fraction. Timestamps and the transparent clock of sync frames are 80-bit
values in units of 2^-16 ns. A core cycle is 1/600 MHz, about 1.667 ns.

2 Parameters and build options
==============================

2.1 Parameters
--------------

The top level ``nk_top`` takes the parameters below. Sizes smaller than the
default are used for the multi-switch test network and for layout.

============== ============= ======================================================
Parameter      Default       Meaning
============== ============= ======================================================
PORT_GMII      8'b1100_0000  Bit p set makes network port p a GMII port, otherwise
                             it is XGMII.
NUM_CELLS      16,384        Buffer cells of 64 bytes. A power of two from 256 to
                             16,384.
NUM_VLS        4,096         Virtual links. A power of two from 16 to 4,096.
BE_TABLE_SETS  2,048         Sets of the 4-way BE table. A power of two from 16
                             to 2,048.
SCHED_DEPTH    4,096         Entries per schedule bank. A power of two from 16 to
                             4,096.
EN_LEARNING    1             Address learning and aging.
EN_HOSTPORT    1             Host port (port 8) and its DMA master.
EN_RC_POLICING 1             RC gap and jitter policing.
EN_RESIDENCE   1             Residence and cable-delay correction of forwarded
                             sync frames.
EN_STATISTICS  1             Per-port and per-VL statistics.
============== ============= ======================================================

A critical frame whose VL is NUM_VLS or above is treated as an unknown VL.
A table address beyond the built size of its table is unmapped and returns
SLVERR.

2.2 Feature switches
--------------------

A feature that is left out (its switch set to 0) removes its logic. Its
registers then read as zero, ignore writes and answer OKAY. The BUILD
register reports which features are present. The effect of each switch is
given in the table below.

============== ==============================================================
Switch at 0    Effect
============== ==============================================================
EN_LEARNING    No source address is learned and no entry is aged. The BE table
               holds only the static entries written by the host. LEARN_CTRL,
               LEARN_FAIL and LEARN_LOST read as zero.
EN_HOSTPORT    Port 8 is permanently link down. It is removed from every
               egress mask at commit and counted CNT_DROP_LINK there. The
               AXI4 master issues nothing and holds BREADY and RREADY high.
               BLK_HOST reads as zero.
EN_RC_POLICING RC frames are accepted without a gap or jitter check.
               TBL_POLICE reads as zero and CNT_DROP_POLICE does not count. The
               rc_gap and rc_jitter fields of the VL table are still stored.
EN_RESIDENCE   Forwarded sync frames leave with their transparent clock as
               received. The receiving node still adds its own ingress cable
               delay for its own use (section 9.2).
EN_STATISTICS  The per-port counters and byte counters and TBL_VL_STATS read
               as zero. The fault log, ECC counters, LEARN_FAIL and
               LEARN_LOST remain.
============== ==============================================================

3 Pins
======

3.1 Clocks and resets
---------------------

Every clock domain has its own active-low reset. The port resets are
synchronous to their clocks, and the core reset is asserted asynchronously
and released in the core clock (section 12.1). The clocks and
resets are listed in the table below.

============ ====== ========================================================
Pin          Width  Description
============ ====== ========================================================
i_core_clk   1      Core clock, 600 MHz. The AXI4-Lite slave and the AXI4
                    master run on it.
i_core_rst_n 1      Core reset.
i_rx_clk     8      Receive clock per network port, 156.25 MHz (XGMII) or
                    125 MHz (GMII).
i_rx_rst_n   8      Receive reset per network port, in its receive clock.
i_tx_clk     8      Transmit clock per network port, as i_rx_clk.
i_tx_rst_n   8      Transmit reset per network port, in its transmit clock.
============ ====== ========================================================

3.2 Network ports
-----------------

Each network port has both pin groups below. The group that the port does not
use (set by PORT_GMII) is ignored on input and driven idle on output. Idle is
TXD = 0x0707070707070707 with TXC = 0xFF on XGMII, and TX_EN = TX_ER = 0 with
TXD = 0 on GMII.

============== ======== ====================================================
Pin            Width    Description
============== ======== ====================================================
i_xgmii_rxd    8 x 64   XGMII receive data, lane 0 in bits [7:0].
i_xgmii_rxc    8 x 8    XGMII receive control, one bit per lane.
o_xgmii_txd    8 x 64   XGMII transmit data.
o_xgmii_txc    8 x 8    XGMII transmit control.
i_gmii_rxd     8 x 8    GMII receive data.
i_gmii_rx_dv   8        GMII receive data valid.
i_gmii_rx_er   8        GMII receive error.
o_gmii_txd     8 x 8    GMII transmit data.
o_gmii_tx_en   8        GMII transmit enable.
o_gmii_tx_er   8        GMII transmit error.
i_phy_link_up  8        PHY link status, asynchronous, high when up.
============== ======== ====================================================

A port is up to the core when i_phy_link_up is high, no XGMII link fault is
received (section 3.6), neither of the port's clock domains is in reset, and
the port's CTRL.ENABLE bit is set. A port with CTRL.ENABLE clear is link down
to the core. Its MAC still receives and counts frames, and the ingress drops
them as CNT_DROP_NOT_READY. LINK_STATUS shows this state for every port, and
bit 8 is the host port (up while EN_HOSTPORT is set, HOST_CTRL.ENABLE is set
and the core is out of reset). The link is up about 3 port cycles plus 3 core
cycles after i_phy_link_up rises, and never less than 192 core cycles after
it went down, because the MAC first learns the outcome of every frame it held
(section 6.8).

3.3 Register slave
------------------

The register slave is AXI4-Lite with 24-bit byte addresses and 32-bit data.
Its pins are i_axil_* and o_axil_* of ``nk_top``. The rules that apply to
every access are these:

* Address bits [1:0] are ignored.
* A write to a register held in nk_csr applies per byte lane. A lane whose
  WSTRB bit is 0 keeps its bits, and a W1C bit is cleared only when its lane
  is written. FAULT_POP acts on any write, and STATS_CLEAR needs lane 0. A
  write to a unit register or table writes the whole word whatever WSTRB
  holds.
* AWPROT and ARPROT are ignored.
* An access to an unmapped address returns SLVERR and has no effect.
* A write to a read-only register is ignored and answered OKAY. A write to a
  read-only table (TBL_BE, TBL_POLICE, TBL_VL_STATS) returns SLVERR. A read of
  a write-only register returns 0.
* Reserved bits read as zero and ignore writes, except in the quota
  registers, ENTRIES0, ENTRIES1 and SLEW_LIMIT, which compare the whole
  written word with their limit (sections 11.3, 11.11 and 11.13).
* One access is served at a time. When a read and a write are both waiting
  they are served in turn, and either may complete first. Software that needs
  the write first waits for BVALID.
* An access to a register held in nk_csr or in BLK_HOST, or to an unmapped
  address, is answered within 8 core cycles under any traffic. The count
  starts at the rising edge of the core clock at which the slave holds the
  address and, for a write, the data, or at the edge after the previous
  response was taken if that is later. It ends at the first edge at which
  BVALID or RVALID is asserted. The host port serves its registers apart
  from its DMA, so a write of PROD never waits for a descriptor fetch, a
  frame transfer or the ingress.
* An access to any other unit register or table can wait, and its response
  is given when the owning unit has served it.
* An access to a unit register or table that the unit has not answered by
  the 65,536th core cycle of its request, counting the first cycle in which
  nk_csr presents it as the first, is ended with SLVERR and read data 0, and
  FAULT_CSR_TIMEOUT is logged (section 7). A write ended this way may still
  take effect when the unit serves it. An answer that the unit gives later is
  discarded, and the unit is presented no further access until that answer
  has come. The limit is about twice the INIT_DONE bound of section 12.1, so
  an access held by an initial sweep is answered before it, and no unit of a
  working chip reaches it.

3.4 DMA master
--------------

The host port moves frames and descriptors through an AXI4 master with 4-bit
IDs, 48-bit addresses and 128-bit data (pins o_axi_* and i_axi_*). It issues
INCR bursts of 16-byte beats (AxSIZE = 4) that do not cross a 4 KiB boundary,
keeps several reads and writes outstanding, and accepts responses with any
delay. Any response other than OKAY stops the ring concerned (section 6.9).

The IDs and bursts are listed in the table below. Read data of different IDs
may return in any order and may be interleaved beat by beat. RREADY and
BREADY are held high.

=================== ======== ===============================================
Transfer            ID       Burst
=================== ======== ===============================================
Descriptor fetch    Ring r   Up to eight whole descriptors of one ring, not
                    (0 to 5) past the end of the ring. One fetch per ring is
                             outstanding at a time.
Frame read          8 to 15  Up to 32 beats, ending at a 512-byte boundary or
                             at the end of the frame. Up to eight are
                             outstanding.
Frame write         0        As a frame read. The write strobes cover the
                             frame's bytes only.
Descriptor          0        Two beats, the whole descriptor, every byte
write-back                   strobed.
=================== ======== ===============================================

The write data of a burst is sent only after its AWVALID has been accepted,
and write data follows the order of the write addresses. A descriptor is
written back only after every write of its frame has been answered.

3.5 Interrupt
-------------

o_irq is an active-high level in the core clock domain. It is the OR of the
bits of IRQ_CAUSE that are also set in IRQ_MASK.

3.6 XGMII link faults
---------------------

An XGMII port takes the link fault signalling of the 10 Gb/s reconciliation
sublayer. A fault ordered set is a half column (lanes 0 to 3 or lanes 4 to 7)
whose first lane holds the control character 0x9C and whose next three lanes
hold the data bytes 0x00, 0x00 and the fault code, 0x01 for local fault and
0x02 for remote fault. Received sets are taken in lane order, lane 0 before
lane 4.

Sets of one type that follow each other form a run. A set of the other type
starts a new run, and 128 columns without a fault ordered set end the run. A
fault begins at the fourth set of a run and takes the run's type, and a fault
of the other type that was in force ends then. A fault ends when 128 columns
pass without a fault ordered set. Three sets, or sets of both types mixed,
therefore start no fault.

While a fault is in force the port is link down to the core (section 6.6),
no frame is sent, and LINK_STATUS and IRQ_CAUSE.LINK follow. The transmit
pins carry the columns given in the table below from a few port cycles after
the fault begins. A frame on the wire at that moment is cut. The column at
which it is cut holds /E/ (0xFE with its control bit set) in all eight lanes,
the columns of the table follow, and the frame is counted as section 6.6
gives for a frame in flight. The counter in the table counts once at the
port each time a fault of its type begins.

============ ================================================ ====================
Fault        Transmit columns                                 Counter
============ ================================================ ====================
Local fault  Remote fault ordered sets in lanes 0 and 4       CNT_LOCAL_FAULT
Remote fault Idle                                             CNT_REMOTE_FAULT
============ ================================================ ====================

The link is up again about 3 port cycles plus 3 core cycles after the fault
ends, when the other conditions of section 3.2 hold. A GMII port has no fault
ordered sets. Its link follows i_phy_link_up, and its two fault counters stay
at 0.

4 Frame reception
=================

4.1 MAC receive checks
----------------------

A frame may start in lane 0 or lane 4 of an XGMII column. The start column
must hold /S/, six 0x55 bytes and 0xD5 on XGMII, and on GMII any number of
0x55 bytes must be followed by 0xD5. A frame that starts otherwise is ignored
and counted nowhere. The gap between received frames must be at least 5
bytes.

A frame of 64 to 9,216 bytes (L, FCS included) with a correct FCS and no
code error is a good frame. Every frame is checked by the receive MAC as
shown in the table below. A frame that fails is not forwarded, and any
cells it used are freed. When several conditions apply, the first in the
order overflow, code error, length, FCS decides the counter.

=================================== ================= ==========================
Condition                           Counter           Note
=================================== ================= ==========================
Good frame                          CNT_RX_FRAMES     L added to the RX byte
                                                      count.
FCS error                           CNT_RX_FCS_ERR
L below 64 (runt)                   CNT_RX_LEN_ERR
L above 9,216                       CNT_RX_LEN_ERR    Truncated to 9,208 stored
                                                      bytes and ended with an
                                                      error.
XGMII control character other than  CNT_RX_CODE_ERR
/T/ inside a frame, GMII RX_ER
Crossing FIFO overflow              CNT_RX_OVERFLOW   Truncated and ended with
                                                      an error.
SFD while the receive crossing      CNT_RX_OVERFLOW   Dropped whole in the MAC.
holds more than half its words
Cut by a port RX reset              CNT_RX_CODE_ERR   Section 12.2.
=================================== ================= ==========================

Exactly one of these counters counts each frame whose SFD was received while
the core was out of reset. The ingress holds its side of the crossing ready
except for a few cycles, and an overflow therefore does not occur at line
rate.

Reception does not depend on i_phy_link_up. A frame that the PHY ends early
is counted by how it ends.

4.2 Classification
------------------

The ingress parses DA, SA, one optional 802.1Q tag (TPID 0x8100 at bytes 12
and 13) and the EtherType of every frame, and sends one classification request
per frame. The verdict of a frame whose L is below 18, with its drop counter
and fault record, is free. Frames are forwarded unmodified. No tag is added or
removed, and only the transparent clock of a sync frame is changed in transit
(section 9.2).

A frame is critical when DA[47:16] equals CT_MARKER. Its VL is DA[11:0]. All
other frames are BE frames. Note that CT_MARKER resets to 0. A frame with a DA
of 00:00:00:00:xx:xx is therefore critical after reset and is dropped as an
unknown VL until the VL table is written.

Frames whose first word reaches the ingress before STATUS.INIT_DONE is set,
or on a port whose CTRL.ENABLE is clear, are dropped and counted
CNT_DROP_NOT_READY.

4.3 Critical frames
-------------------

The VL entry of a critical frame decides its handling. The checks below are
made in this order, and the first that fails drops the frame, counts
CNT_DROP_VL at the ingress port, and logs the fault shown.

================================================ ===================
Check                                            Fault
================================================ ===================
VL below NUM_VLS, entry valid, class not 0 (BE)  FAULT_VL_UNKNOWN
Ingress port equals the entry's in_port          FAULT_VL_PORT
DA[15:12] is zero                                FAULT_VL_DA
================================================ ===================

A frame that passes has the entry's class (TT, RC or SYNC). A TT frame is
then checked against its acceptance window (section 4.4), an RC frame is
policed (section 4.5), and a sync frame is checked against its VL (section
9.2). Its egress mask is the entry's mask with the ingress port removed, and
a frame that has passed every check but has an empty mask is dropped and
counted CNT_DROP_NO_DEST at the ingress port. Each fault record carries the
ingress port and DA[11:0].

4.4 TT acceptance windows
-------------------------

A TT frame whose VL entry has win_enable set is accepted only inside its
acceptance window, which is defined in the ingress port's schedule cycle. Let
t be the frame's SFD timestamp in local time, C the start of the ingress
port's cycle that contains t, and b the schedule bank active in that cycle.
The frame is inside its window when

    win_offset_b <= t - C < win_offset_b + win_width_b

with t - C taken at the full 2^-16 ns resolution and win_offset_b and
win_width_b (in ns) taken from the VL entry fields win_offset0/win_width0 or
win_offset1/win_width1. The cycle containing t may be the one before the
current cycle. If the ingress port has no running schedule, or t lies before
the previous cycle's start, the frame is outside. The current and previous
cycles are those of the port's schedule a few core cycles after the frame's
first word reaches the ingress. The port has no current cycle while its
schedule is stopped, before its first cycle starts and during a catch-up
(section 10), and no previous cycle in the first cycle after a start or a
catch-up.

A frame outside its window is dropped, counted CNT_DROP_WINDOW at the ingress
port and in the window drop count of its VL, and FAULT_TT_WINDOW is logged.
Because timestamps are within +/-0.84 ns of the true SFD instant, a frame 1 ns
outside its window is always dropped. VLs sourced by the host port have
win_enable clear, because port 8 has no schedule.

4.5 RC policing
---------------

Each VL keeps the earliest instant N at which its next frame may arrive, in
whole ns of the monotonic count (section 8). Let a be the frame's monotonic
SFD timestamp rounded down to whole ns, and G and J the rc_gap and rc_jitter
fields of the VL entry in ns. An RC frame is accepted when

    a + J >= N

and is otherwise dropped, counted CNT_DROP_POLICE at the ingress port and in
the policing drop count of its VL. No fault is logged. N is 0 after reset, so
the first frame of a VL is always accepted.

When an accepted frame ends good, N becomes max(a, N) + G. The update is held
until the MAC end status of the frame is known. It is applied before the next
classification request of the same ingress port, and it is discarded if the
frame ends with an error. A frame dropped by policing does not change N. A
frame that is accepted by the policer and dropped later (quota, backlog, no
destination) still updates N. The monotonic count is used because it is not
stepped or slewed. A clock correction then neither admits a burst nor drops a
conforming frame.

4.6 BE frames
-------------

The effective priority of a BE frame is the tag PCP, or the ingress port's
default PCP when the frame is untagged. Its VID is the tag VID, or the
ingress port's PVID when the frame is untagged or the tag VID is 0.

A BE frame whose ingress port is not a member of its VID in the VLAN table is
dropped and counted CNT_DROP_VLAN at the ingress port. No fault is logged.
Otherwise the egress mask is found as follows:

* A unicast DA found in the BE table under the frame's VID gives the mask of
  that entry's port. An entry whose port is above 8 gives an empty mask.
* An unknown unicast DA, and any group DA (DA[40] set, broadcast included),
  floods to the members of the VID. A group DA floods even when the host has
  written it into the BE table.

The ingress port is then removed from the mask, and an empty mask drops the
frame (CNT_DROP_NO_DEST at the ingress port). The queue is the ingress port's
PCP_MAP entry for the effective priority.

4.7 Learning and aging
----------------------

A learning request is made for a BE frame that ended good, was not dropped
by the VLAN check, and has a unicast SA. Learning is active while EN_LEARNING
is set and LEARN_CTRL[0] is set. The request is handled as follows:

* If {SA, VID} is in the BE table as a static entry, nothing changes.
* If it is present as a dynamic entry, its age becomes 0 and its port becomes
  the ingress port.
* If it is absent, it is written into the lowest free way of its set as a
  dynamic entry with age 0.
* If the set has no free way, LEARN_FAIL is incremented and nothing changes.

A learning request is held until the frame's good end status and is applied
before the next classification request of the same ingress port. A frame
that ends with an error makes no request. Learning requests wait for the
table in a queue of 16, which passes one request to the table in every second
core cycle unless a host BE command or BE table read takes that cycle. A
request that arrives while 16 wait is lost and counted in LEARN_LOST. Each
port has at most one request waiting, so the queue does not overflow in
normal operation, and LEARN_LOST stays 0.

When the aging period in LEARN_CTRL is not 0, every set is swept once per
period. The sweep removes each dynamic entry whose age is 3 and increments the
age of every other dynamic entry. An entry that sees no traffic is therefore
removed between three and four periods after its last refresh. Static entries
are not aged, and learning does not move them.

The BE set index is the XOR of the log2(BE_TABLE_SETS)-bit slices of the
60-bit key {VID, MAC}, starting at bit 0, with the last slice padded with
zeros. For 2,048 sets, the key {VID 1, MAC 00:11:22:33:44:55} falls in set
0x6AD, and the key of all ones falls in set 0x7E0.

5 Buffer and commit
===================

5.1 Quotas
----------

Each frame belongs to one quota class: TT (which includes sync frames), RC or
BE. A frame of c bytes stored occupies ceil(c / 64) cells, and cell k holds
the stored bytes 64k to 64k + 63. A cell is allocated only while the cells
held by its quota class are below that class's quota (QUOTA_TT, QUOTA_RC,
QUOTA_BE), and BE therefore cannot take a TT or RC cell. A quota may be
lowered below the cells in use, and no cell of that class is then allocated
until the use falls below the quota.

If the quota runs out in the middle of a frame, the rest of the frame is
still accepted from the ingress and discarded, the cells already written are
freed, and CNT_DROP_QUOTA is counted at the ingress port. FAULT_QUOTA_TT is
logged for a TT or sync frame and FAULT_QUOTA_RC for an RC frame.

The ingress writes a frame into the buffer only after its classification
verdict has forwarded it. A frame dropped at the ingress (CNT_DROP_NOT_READY,
CNT_DROP_VL, CNT_DROP_VLAN, CNT_DROP_WINDOW, CNT_DROP_POLICE, or
CNT_DROP_NO_DEST counted by the ingress) never holds a cell. A frame that the
MAC ends with an error holds the cells written before its end, which are
freed as section 5.4 gives.

Each cell is checked against its quota once, when the cell writer takes it.
On a network port the check of cell k is made no earlier than the instant at
which the last byte of the cell is on the receive pins, and no later than
D_ALLOC after it. For the last cell of a frame that byte is the last FCS
byte. A byte is on the pins at the rising receive clock edge that samples it.
On port 8 the check is made no earlier than the read beat that carries the
last byte of the cell, and no later than D_ALLOC after the last beat of that
read burst and of every earlier frame read of port 8. The cells of one port
are checked in their order of arrival, and the order between ports is free
within these bounds. D_ALLOC is given in the table below.

========== ========
Port       D_ALLOC
========== ========
XGMII      240 ns
GMII       160 ns
Port 8     5.5 us
========== ========

D_ALLOC is a count with every other port ahead of the cell at each arbiter on
its path. The classification request waits behind one request and one replay
of each of the eight other ports (17 lookup slots of two core cycles) and
behind its own port's learning hold and replay (50 cycles), and its verdict
then takes 16 cycles, which makes 100 core cycles from the first word at the
ingress to the verdict. On XGMII the last word of the first cell reaches the
ingress at least 12 cycles after the first word. On GMII it comes at least
115 cycles after it, so the verdict is always back there. The cell writer
grants one cell in every second core cycle, in round robin over the nine
ports. The MAC passes a word to the receive crossing only once the next 8
bytes have arrived, because it holds back one 8-byte chunk to strip the FCS,
which on GMII costs 8 port cycles. The table below gives each term of the
count.

=================================================== ============ ============
Term                                                XGMII        GMII
=================================================== ============ ============
MAC, last byte sampled to the crossing write        6 port       13 port
                                                    cycles       cycles
Crossing and ingress FIFO                           6 cycles     6 cycles
Verdict after the last word of the cell             88 cycles    0 cycles
Cell assembly                                       1 cycle      1 cycle
Cell writer, 8 grants ahead and the slot phase      17 cycles    17 cycles
Grant to allocation and quota check                 2 cycles     2 cycles
Core part                                           114 cycles   26 cycles
                                                    (190.0 ns)   (43.3 ns)
MAC part                                            38.4 ns      104.0 ns
Worst delay                                         228.4 ns     147.3 ns
D_ALLOC                                             240 ns       160 ns
=================================================== ============ ============

The count takes the port's previous frame as retired (its verdict back and
its end received) when the first word of the frame reaches the ingress. On
GMII, and on XGMII after a frame of 224 bytes or more, this always holds.
Frames of fewer than 224 bytes received back to back on XGMII can leave the
previous frame's verdict outstanding, and its wait is then added to the
count. The cells of later frames are written at least as fast as they
arrive, so a cell that waits behind the cells of an earlier frame is still
within D_ALLOC.

Port 8 passes read data to the ingress once its read burst and every earlier
burst have completed, and the ingress then takes it at the rate of the cell
writer. The port 8 figure allows for 4 KiB in the read reorder slots, 256
bytes in the output FIFO and 1 KiB in the ingress FIFO ahead of the cell (85
cells at 18 core cycles each), and for a verdict of 100 core cycles for each
of up to 17 frames among them.

While no cell is free, a cell of a class below its quota waits at the
ingress until a release frees one. Because the quotas sum to at most
NUM_CELLS (section 11.3), this happens only after a quota has been lowered
below the cells in use. A cell of a class at its quota does not wait for a
free cell. It is refused as soon as the cell writer reaches it, so a full
buffer never holds back the ingress.

5.2 Commit and pruning
----------------------

When the last cell of a frame is written and its end status is good, the
frame is committed. At most one frame is committed per core cycle. At commit
every port p in the frame's egress mask is checked in the order below. The
first rule that applies removes p from the mask and counts the counter shown
at port p.

==== =================================================== ==================
Step Rule                                                Counter at port p
==== =================================================== ==================
1    Port p is link down.                                CNT_DROP_LINK
2    The frame is TT and TT dispatch is inactive on p.   CNT_DROP_TT_STOP
3    The cells held by p for the frame's quota class,    CNT_DROP_BACKLOG
     plus the frame's cells, exceed p's backlog limit
     for that class.
4    The frame is TT, p is a network port, and p's       CNT_DROP_TT_LIMIT
     queue of its VL already holds tt_limit frames not
     yet taken for staging (a tt_limit of 0 counts as
     1). FAULT_TT_LIMIT is logged.
==== =================================================== ==================

The cells held by a port for a class are the cells of every frame of that
class committed to the port and not yet released by it. A frame that no port
takes is freed at once and counted CNT_DROP_NO_DEST at its ingress port. No
frame is ever committed with a reference count of zero.

TT dispatch is active on network port p when p's schedule is running and the
node is synchronized or CTRL.FREE_RUN is set. The TT-stop rule does not apply
to port 8, which has no schedule.

5.3 Queue choice
----------------

Each egress port has one TT queue per VL, eight RC queues, eight BE queues and
one sync queue. Port 8 has one TT queue in place of the per-VL queues. A
committed frame enters, at each port that took it, the queue chosen below.

===== ==========================================================
Class Queue
===== ==========================================================
TT    The TT queue of the frame's VL (port 8: its one TT queue).
SYNC  The sync queue.
RC    RC queue rc_queue of the VL entry.
BE    BE queue PCP_MAP[priority] of the ingress port.
===== ==========================================================

Every queue is first in, first out in commit order.

5.4 Reference counts and release
--------------------------------

The reference count of a committed frame is the number of ports in its final
mask. Each of those ports releases the frame exactly once, when it has read
the frame's last cell for sending, or when it drops or drains the frame. A
release returns the port's held cells for the frame's class. The frame's
cells return to the free list, and its quota class cells are returned, when
the last release arrives. Cells are conserved, and FREE_CELLS plus USED_TT,
USED_RC and USED_BE equals NUM_CELLS in every cycle. A freed frame's cells
are back in FREE_CELLS, and out of the USED register of its class, within 64
core cycles of the event that freed it (the core cycle in which the buffer
takes the last release, the end of a frame with an error, the cell that ran
out of quota, or a commit with no taker). A commit follows the quota check of
the frame's last cell by 3 core cycles.

A port passes its releases to the buffer one at a time, and the buffer takes
one after at most eight releases of other ports. The release path, from the
port's release to the return of its held cells and, for the last release, of
the class cells, takes at most 80 core cycles (133.3 ns) when no earlier
release of the same port is waiting. Each release that waits ahead of it at
the port adds at most 40 core cycles. The path is counted with every release
ahead of it freeing a frame, so that the buffer admits one release in every
fourth core cycle as its queue of freed frames drains (3 cycles to the
port's release register, 36 in the release arbiter and 40 until the cells
are back, 79 in all).

The table below gives the instants at which a port releases a frame that it
sends, measured at the pins of that port. The earliest instant is that of
the release itself. The latest is the instant by which the port's held cells
and, after the last release, the class cells have been returned, and it
includes the release path.

================== =============================== ==========================
Frame              Released no earlier than        Cells returned no later
                                                   than
================== =============================== ==========================
Untimed, XGMII     605 ns before its last byte     140 ns after its last
                   leaves the pins                 byte leaves the pins
Untimed, GMII      5,750 ns before its last byte   140 ns after its last
                   leaves the pins                 byte leaves the pins
Timed, XGMII or    L_TT before its launch instant  140 ns after its last
GMII                                               byte leaves the pins
Port 8             No bound                        140 ns after the last
                                                   write data beat of the
                                                   frame
================== =============================== ==========================

A port reads the last cell of a frame before the frame's last word is passed
to the MAC (or to the host port), so every latest instant follows from the
release path. An untimed frame is read only while the port's fetch FIFO of 8
words has room, and its rest is then held in the MAC's transmit FIFOs. Its
release therefore comes no earlier than D_AHEAD (section 6.1) plus 8 word
times (204.8 ns on XGMII, 2,048 ns on GMII) before its last byte leaves. A
timed frame (TT, or a forwarded sync frame) is read from its staging, which
is no earlier than L_TT before its launch instant T, and T is the instant of
its first word on the pins less T_FIX (section 6.5). Port 8 writes a frame to
host memory at the pace of the AXI4 slave, so its release has no lower bound
against the writes.

A copy that a port drops without sending it is released no earlier than its
commit, and no later than the table below gives. The release path follows
each instant given.

============================== ================================================
Drop at the egress port        Release
============================== ================================================
TT limit (CNT_DROP_TT_LIMIT)   Within 12 core cycles of its commit.
Guard band (CNT_DROP_GUARD)    Within 32 core cycles of the later of its commit
                               and the choice or drop of the copy ahead of it
                               in its queue.
Stale or long TT head          Within 8 core cycles of the staging instant of
(CNT_DROP_TT_LATE)             its window (section 6.2), plus 16 core cycles
                               for each head examined at that window up to it
                               and 18 core cycles for each cell of the stale
                               heads among them, which are read before they
                               are dropped.
Host ring                      When port 8 takes it in the order of section
(CNT_DROP_HOST_RING)           6.1, within 32 core cycles of the later of its
                               commit and the last write data beat of the frame
                               that port 8 took before it (or the release of
                               that frame, if it was dropped too). A frame that
                               reaches the host port when its ring no longer
                               takes frames is released as a sent frame.
Drain (CNT_DROP_DRAIN)         As section 6.6 gives.
============================== ================================================

5.5 Frame order
---------------

Frames from one ingress port are committed in the order in which they were
received, and every queue sends its frames in commit order. Frames of one
ingress port that share a queue (one TT VL, one RC queue, one BE queue, or
the sync queue) therefore leave each egress port in their order of arrival,
although any of them may be dropped. No order is kept between queues, so
frames of one class but of different queues may overtake each other.

6 Transmission
==============

6.1 Service order
-----------------

Each egress port chooses its next frame in the order below.

1. TT. At each TT window of the port's schedule, the head frame of the
   window's VL queue is launched at the window start (section 6.2).
2. Sync. Once the node is synchronized, the sync queue is served only inside
   sync windows. Before that, sync frames are sent as soon as the wire is
   free, ahead of RC and BE (section 6.3).
3. RC. Frame-based round robin over the eight RC queues, starting at queue 0
   after reset. After a frame from queue q is chosen, the search starts at
   queue q + 1 (mod 8).
4. BE. Strict queues (BE_STRICT bit set) first, higher queue number first.
   The weighted queues then share the rest by deficit round robin [DRR],
   starting at queue 0 after reset. The quantum BE_QUANTUM is added when the
   round visits a queue that holds a frame, and a frame costs its stored
   length (L - 4 bytes). A visit serves head frames while the deficit covers
   them. A frame longer than the quantum waits as many rounds as it needs. A
   weighted queue found empty loses its deficit, and a head passed over by the
   guard band keeps it and gets no quantum on that visit. The round moves on
   only while at least one weighted head fits the guard band, so a TT window
   that holds the wire leaves the round at its queue.

Every frame chosen under 2 to 4 must also pass the guard band of section 6.4.

The next untimed frame is chosen late, so that a head that arrives while the
wire is busy still competes. An RC, BE or untimed sync head is chosen only
once every word of the untimed frame before it has been passed to the MAC
(on port 8, to the host port). The rest of that frame is then held in the
MAC's transmit FIFOs, at most 14
words of 32 bytes, so a head is chosen no earlier than D_AHEAD before the last
byte of the frame ahead of it leaves the pins. The fetch of the first cells
takes far less than those words need to leave, so back-to-back frames still
leave at line rate. An RC frame that is at the head of its queue at least T_RC
before that last byte leaves, and that passes the guard band, is therefore
chosen before the next BE frame. A BE frame chosen earlier is not taken back. The table below gives both bounds.

========== ========= =========
Port type  D_AHEAD   T_RC
========== ========= =========
XGMII      400 ns    450 ns
GMII       3,700 ns  3,750 ns
========== ========= =========

An RC head that fits only the longer gaps of a schedule could lose every one
of them to shorter heads, so the egress holds it for the next gap that fits
it. The guard band passes a head over in every core cycle in which the head is
at the front of its queue with its margin settled and fails the check of
section 6.4, which includes every cycle in which a window or timed frame holds
the wire. An RC head becomes held once a whole schedule cycle (the cycle
length of the running bank) has passed since the guard band first passed it
over. Its count restarts when it passes the guard band while another head of
the port is held. A held head stays held until it is chosen. No head is held
or counted while the port runs no schedule.

In every core cycle in which a held head passes the guard band, a held head
is chosen ahead of every other RC and BE head. Every head of the port is
judged in the same core cycle against the same S and T_next, so no other RC or
BE head is chosen in a gap before the held head has been judged against that
gap. In a gap in which the held head does not pass, the other heads that pass
are chosen in the order above. Each of them ends before T_next and so never
delays the held head, because the next gap opens at the end of the window
that follows, whatever was sent before it. When several heads are held, the
RC round robin chooses among the held heads that pass.

A held head therefore leaves in the first gap that fits it (section 6.4) and
that opens after it became held, unless another held head is chosen first in
that gap. It may also leave in the gap in which it became held, if it passes
there. A head becomes held up to 20 ns after its count reaches the cycle
length, and its count starts up to 20 ns after the first core cycle in which
the guard band reads a local time at which the head fails. For a choice made
within 20 ns of either instant, the head may be taken as held or not, and
either order is correct.

6.2 TT dispatch
---------------

A TT window is a schedule entry whose SYNC bit is clear. It reserves the wire
from its start for its length whether or not its queue holds a frame. This
keeps every frame of another class off the wire during a TT window.

At the staging instant, the TT lead time L_TT = 1,000 ns before the window
start, the egress examines the head of the window's VL queue. A head is
dropped when it is older than one cycle at the window (the window start minus
its SFD timestamp exceeds the cycle length), counted CNT_DROP_TT_LATE and
logged as FAULT_TT_STALE. A head whose wire time W, with the margin W >> 10 of
section 6.4, exceeds the window length is dropped, counted CNT_DROP_TT_LATE
and logged as FAULT_TT_LONG. Dropped heads are released and the next head is
examined. The first head that passes is staged and launched at the window
start, and an empty queue leaves the window idle. A frame committed less than
L_TT before the window start may be sent in that window or wait for the VL's
next window, and either outcome is correct.

A head is examined only while the window start is at least L_STAGE = 100 ns
ahead of local time, so that no frame enters the timed transmit FIFO after its
launch instant. Once the start is closer, the window sends no frame and stays
reserved, and the heads left in the queue wait for the VL's next window. No
fault is logged and nothing is counted, because no frame is dropped. This
arises only when the egress reaches a window late, after a forward step
(section 10.4) or while the frames of earlier windows fill the timed transmit
FIFO.

A staged timed frame is always launched at its instant, whatever happens to
the synchronization state afterwards. A clock step waits until no port holds
a staged timed frame. A frame is held as staged from the core cycle in which
the egress takes its window, or takes the sync frame, until its launch. The
take follows the staging instant by up to 8 core cycles. A step applied in
those cycles finds the window not yet taken, and section 10.4 applies to it
as to any window after a step.

6.3 Sync frames
---------------

Sync frames are timed frames. Each is staged in the timed transmit FIFO and
launched at an instant chosen by the egress, and its transparent clock is
patched for that instant (section 9.2). A sync frame generated by the node
itself carries the instant at which its SFD must leave the pins, which the
configuration places inside a sync window. A forwarded sync frame is launched
no earlier than L_TT after it reaches the head of the sync queue, at the first
instant at which the wire is free. Once the node is synchronized, the whole
frame must also fit in a sync window, and otherwise it waits for the next one.
Before synchronization it needs only to pass the guard band.

The rules below settle how the egress applies this. Port 8 has no timed
stream and sends sync frames untimed, in the order of section 6.1.

* A forwarded sync frame is chosen with the launch instant L = now + L_TT,
  and only when F <= L + T_FIX. Once the node is synchronized and a schedule
  runs, it must also lie in the sync window taken last (window start <= L and
  L + W + (W >> 10) <= window end). Before synchronization L + W + (W >> 10)
  must not pass the next TT window, and a sync window at the head of the
  window stream stands for the TT window behind it. Without a running
  schedule only the wire-free condition applies.
* A generated frame is launched at its SFD instant minus T_FIX minus 7 byte
  times of the port, rounded to the nearest ns, which is 42 ns earlier on
  XGMII and 100 ns earlier on GMII. Receivers then find it permanent where
  section 9.3 expects it, as they find the masters' frames. It is taken from
  nk_sync when local time reaches that launch instant minus L_TT, and one
  whose launch instant has already passed is taken and launched at once. While
  the port is link down, generated frames are taken and discarded.
* Every timed frame of a port is staged at its launch instant minus L_TT,
  so timed frames leave in the order of their launch instants.

6.4 Guard band
--------------

The guard band keeps untimed traffic out of the TT and sync windows. The
egress keeps the instant F at which its wire becomes free, in local time of
the first word on the pins. A head frame with wire time W is taken to start at
S = max(F, now + D_START), where D_START is the worst delay from the choice to
the first word on the pins (190 ns on XGMII, 200 ns on GMII, counted below) and
now is the local time of the core cycle in which the frame is chosen. It may be
chosen only if

    S + W + (W >> 10) <= T_next

where T_next is the start of the port's next window. For RC and BE frames that
is the next TT or sync window. For a sync frame it is the next TT window.
After an untimed frame is chosen, F becomes S + W + (W >> 10). After a timed
frame launched at T, F becomes T + T_FIX + W + (W >> 10). When a window (TT or
sync) of start T and length D opens, F becomes at least T + D + T_FIX, so no
untimed frame is chosen into the rest of a window once its TT frame has ended,
and an empty window stays free as section 6.2 requires. An untimed frame is
not chosen before local time reaches the end of a window that has opened or
of a timed frame that has been launched, because nothing else holds it off
the idle wire. That end is the F that the window or frame sets, which is T +
D + T_FIX for a window, so that the first untimed word cannot reach the pins
inside it. A staged timed frame that is not in a window (a generated or
forwarded sync frame) ends the gap at its launch instant as a window would. Comparing with the
window start rather than with its first word on the pins (T_next + T_FIX)
leaves a further margin of T_FIX. The margin W >> 10 (977 ppm) covers the
largest rate correction (500 ppm), the largest slew (SLEW_LIMIT, at most 244
ppm) and the port clock tolerance (100 ppm). A head that fails is passed over
and another queue may be served. With no running schedule there is no next
window and every head passes, and a running schedule that offers no window
and has no window taken also passes every head.

W is counted in whole ns and rounded up: W = ceil((8 + L + G) x 0.8) on XGMII
and (8 + L + G) x 8 on GMII, with G the largest gap of section 1.2. The margin
W >> 10 is taken from that value. For a 64-byte frame W is 70 ns on XGMII and
672 ns on GMII. Heads are compared with their own W only, and the choice of
the next head waits 8 core cycles after each choice while a schedule runs. A
head that passes is not held back otherwise, except by the late choice and a
held RC head of section 6.1, the end of a window or timed frame above and the
holds after a step below. Unless another frame is chosen first, it is chosen
within 16 core cycles of the first core cycle in which it passes and section
6.1 allows a choice, so a head that waits for the end of a window is taken
with S no later than T + D + T_FIX + D_START + 38 ns. The egress rounds now up
to whole ns, so a head that would pass by less than 2 ns may be passed over.

Every gap between consecutive windows of the active bank (the gap across the
cycle boundary included) opens at a window end, so a head can use at most the
longest gap less T_FIX rounded up to whole ns, less D_START and less a further
41 ns (the choice delay and its rounding). A head whose W + (W >> 10) exceeds
that usable gap could never be sent. It is dropped, counted CNT_DROP_GUARD at
the egress port, and released. No other head is dropped by the guard band. On
XGMII with a longest gap of 1,400 ns, for example, a head is dropped when
W + (W >> 10) exceeds 1,132 ns.

A gap opens when local time reaches the F that a window or a launched timed
frame sets at its end (T + D + T_FIX for a window), and closes at the next
window start T_next. It fits a head when the head passes the guard band in the
core cycles in which the gap opens. This holds surely when W + (W >> 10) is no
more than the usable part of the gap, counted as for the longest gap above,
and never when W + (W >> 10) exceeds the gap less T_FIX and D_START. Between
the two, the head may pass or fail at the opening, and either outcome is
correct.

D_START is the worst count from the core cycle of the choice to the first word
on the pins. In the worst case each of the frame's first two cells waits in
the buffer read arbiter behind the port's own timed fetch (a staged TT or
forwarded sync frame) and twice behind each of the eight other ports, host
port included. The arbiter grants one cell read every second core cycle, in
round robin over the nine ports, and the port's timed fetch holds at most one
request ahead of each untimed one. The MAC starts an untimed frame once four
words (two cells) or the whole frame have crossed into its port clock. The
table below gives each term of the count.

===================================================== =========== =========
Term                                                  XGMII       GMII
===================================================== =========== =========
Local time of the choice cycle                        1 cycle     1 cycle
Choice to the first read request                      3 cycles    3 cycles
First cell, 17 grants ahead and the slot phase        35 cycles   35 cycles
First cell, grant to the second read request          7 cycles    7 cycles
Second cell, 17 grants ahead and the slot phase       35 cycles   35 cycles
Second cell, grant to its last word in the crossing   8 cycles    8 cycles
Core part, 89 core cycles                             148.3 ns    148.3 ns
MAC crossing, prefetch and start, 6 port cycles       38.4 ns     48.0 ns
Worst delay                                           186.7 ns    196.3 ns
D_START                                               190 ns      200 ns
===================================================== =========== =========

When the clock is stepped by D ns, D is added to F to keep the wire-free
instant in its place in the new time. No RC, BE or sync frame is chosen from
the step until the schedule offers its next window again, or shows that none
is due before the end of the following cycle, because the schedule offers no
window while it catches up (section 10.4). The rule above that lets every
head pass when no window is offered does not apply in that time.

A forward step moves every later window D ns closer to the frames already
chosen or launched, so it is applied only where it keeps them out of the
windows. Let F_U be the end of the last frame chosen or launched at a port,
S + W + (W >> 10) for an untimed frame and T + T_FIX + W + (W >> 10) for a
timed one. The port's wire is clear for a step of D > 0 when F_U <= now, or
F_U + D <= T_next, or the port has no running schedule. T_next is the next window
that the port's schedule shows before the step. No window of the port can start
before T_next once the step has been applied, because the schedule fires no window
twice (section 10.4). After a backward step that leaves the current cycle ahead of
local time, T_next can be more than a cycle away, and a forward step that ends
every frame before it is then clear as soon as the request has been judged. While
a forward step waits, a head is chosen only if

    S + W + (W >> 10) + D <= T_next

so that a frame chosen in the wait still ends before its next window once the
step has moved that window. A running schedule that shows no window passes no
head while a forward step waits, and a step of 2^30 ns or more passes no head
and is clear only once F_U <= now. Every port is then clear once the frame in
flight at the request has left the wire, which takes at most its wire time
(73.9 us for a 9,216-byte frame on GMII). A backward step moves every window
later and waits only for staged timed frames and for the spacing of steps in
section 8.2. The check is made from registered values, so a port is judged
clear no earlier than 8 core cycles after the request reaches it, and a step
is applied up to 16 core cycles after the last port becomes clear.

Every instant that the egress holds moves with a step, forward or backward.
F, F_U, the end of a window that has opened and the end of a launched timed
frame all get D added, so the hold until a window's or a timed frame's end
ends at the same real instant as without the step. A window that has been
taken and has not opened keeps its start in local time and stays reserved
after a backward step, and the schedule does not offer it again (section
10.4). After a forward step it is offered and taken again unless the step
passes its start. A window whose start a forward step passes is skipped
(section 10.4) and sends no frame. When it is the last window that has
started once the catch-up has ended, the schedule offers it and the egress
takes it as a window that has opened, so the wire stays reserved to its end.
The windows that the step passes ahead of it have ended by then and are not
reserved.

6.5 Launch latency and timestamps
---------------------------------

Every timestamp of the chip, received or sent, refers to the SFD on the wire.
Receive timestamps are within +/-0.84 ns of the true SFD instant in local
time, for any RATE and slew within their limits and port and core clocks within
+/-100 ppm of nominal. The receive SFD instant is the rising receive clock
edge that samples the column holding the SFD, plus 0.8 ns times the SFD lane
(lane 7, or lane 3 of the next column for a lane-4 start), and on GMII the
rising edge that samples the SFD byte. Local time at an instant between two
core clock edges is interpolated between the values that the time base shows
after those edges. Local time and the monotonic count are stamped at the same
instant, and the monotonic timestamp has the same bound against the
monotonic count.

A receive timestamp is local time at the SFD instant in the time base that
held then, so a step of local time applied after that instant is left out of
it. A step is applied at the core clock edge after which the time base shows
it. A step applied more than 0.84 ns after the SFD instant is never in the
timestamp, one applied more than 0.84 ns before it always is, and one in
between may be in it or not. A timestamp keeps its value across later steps,
and the age of a TT frame in section 6.2 is measured against it as it is.

A timed frame launched at local time T has its first XGMII word (or first GMII
preamble byte) on the pins at T + T_FIX, within the dispatch target of section
1.1. The first word is the column that holds /S/ in lane 0, or the first byte
with TX_EN set, and it is on the pins from the rising transmit clock edge that
drives it. T_FIX is the fixed dispatch latency. The launch varies by one core cycle
plus one port cycle (8.07 ns on XGMII, 9.67 ns on GMII), and T_FIX is the
middle of that range, which leaves an error of +/-4.1 ns on XGMII and +/-4.9
ns on GMII. Of T_FIX, the MAC contributes 4 to 5 port cycles from the core
edge that samples the launch to the first word (25.6 to 32.0 ns on XGMII, 32.0
to 40.0 ns on GMII).

The egress raises the launch in the first core cycle in which the integer ns
of local time reach T, with no further advance. Local time at a core clock edge
is the value that the time base shows after that edge. T_FIX for each port
type is given in the table below. It is the middle of the range measured over
3,000 launches at random phases of the two clocks in a bench of the egress and
the MAC alone, and ``make test-dispatch`` checks every TT frame against it.

========== ========= ==================
Port type  T_FIX     Measured range
========== ========= ==================
XGMII      36.4 ns   32.4 to 40.3 ns
GMII       43.5 ns   38.8 to 48.2 ns
========== ========= ==================

A launch is never lost. When the staged frame has not yet reached the port
side of the timed crossing, or the wire is busy, the MAC starts it as soon as
both hold, and every later launch stays paired with its own frame. Link down
discards the launches that the MAC holds, together with the frames. The latency
holds when the staged frame has reached the port side of the timed crossing
and the wire is free at the launch, which L_TT and the guard band provide.
Otherwise the frame starts as soon as the wire is free. The SFD of a sent
frame leaves 7 byte times after its first word (5.6 ns on XGMII, 56 ns on
GMII).

On XGMII an untimed frame starts in lane 0 or lane 4, and a deficit idle
count keeps the mean inter-packet gap at 12 bytes, so back-to-back frames
leave at line rate. A timed frame always starts in lane 0. On GMII every gap
is at least 12 bytes.

6.6 Link down and TT stop
-------------------------

When a port goes link down, its egress ends the frame in flight with an
error on the wire (/E/ on XGMII, TX_ER on GMII), flushes both transmit FIFOs,
releases every frame it holds, and drains every queue of the port by
releasing each frame. The frame in flight, a staged timed frame and every
drained frame are counted CNT_DROP_DRAIN at the port. The frame in flight is
any frame that the port has begun to send and whose last column has not left
the pins when the link goes down. This includes a frame already passed whole
to the MAC, a launched timed frame and a frame cut on the wire. While the port stays
down, commits remove it from every mask and frames that reach its queues are
drained. A multicast frame continues on the other ports, because each port
releases only its own reference. After the link comes back, the port sends
frames committed from then on. Every frame committed to the port before the
link came back is drained, however short the link down, and this includes
the frames still queued or chosen when the link returns. At port 8, the
frames whose write to host memory has begun when the link goes down, at most
eight, are completed and counted as sent.

When TT dispatch becomes inactive on a network port, every TT queue of that
port is drained the same way, counted CNT_DROP_DRAIN, and TT frames are
pruned at commit (CNT_DROP_TT_STOP) until dispatch restarts. Every TT frame
committed before dispatch restarts is drained, and the TT frames committed
after it are kept for their windows.

The drain starts once the timed path of the port is idle, which is after
the launch of a staged timed frame. The egress then reads one TT queue of the
port in every core cycle in which the queue table is not taken by an enqueue,
a dequeue or a TT window. It goes on after the link comes back or dispatch
restarts, until it has read every TT queue of the port once from the eighth
core cycle after that return, and it releases only the frames committed
before the return. A TT window of a VL whose old frames are still queued
drains them before it examines the first frame committed after the return.
The RC, BE and sync queues release their old frames ahead of any choice. On
an otherwise idle port, every frame that was queued at the stop or at link
down is therefore released within 4,200 core cycles (7 us) of the last stop,
link down or return, plus 16 cycles for each frame released.

The TT queues of a port tell apart the frames of four returns. When the link
comes back, or dispatch restarts, for the fourth time since the drain last
read every TT queue of the port, its TT queues stay drained until the drain
has read them all once more, and the TT frames committed in that time are
drained (CNT_DROP_DRAIN). Port 8 drains its one TT queue the same way at link
down, and sends the TT frames committed after the link comes back.

6.7 Double errors
-----------------

A SECDED double error in a word read for transmission poisons the frame. The
egress ends it with an error on the wire, counts CNT_TX_ECC_ABORT instead of
CNT_TX_FRAMES at the egress port, increments ECC_DOUBLE, sets
IRQ_CAUSE.ECC_DOUBLE. FAULT_ECC_DOUBLE is logged once for every cell read
with a double error, with the reading port and VL 0. ECC_DOUBLE counts the
words read with a double error, and ECC_CORRECTED the words read with at least
one corrected codeword. Each port that reads the poisoned frame reports it.

A poisoned frame that link down cuts is counted once at the port. It counts
CNT_TX_ECC_ABORT when its last word was passed to the MAC before the egress
saw the link fall, even if the link then cuts it on the wire, and
CNT_DROP_DRAIN otherwise.

6.8 Sent frames
---------------

A network port counts a frame CNT_TX_FRAMES, and adds its L to the TX byte
count, when the frame's last column has left the pins whole (the column with
/T/ on XGMII, the last FCS byte on GMII). A timed frame is therefore counted
after its launch, and never while it is staged. A frame that link down cuts
or discards before that counts CNT_DROP_DRAIN (section 6.6), and a poisoned
frame counts CNT_TX_ECC_ABORT (section 6.7). The host port counts its sent
frames at write-back (section 6.9). A TT frame launched at window start T
has its SFD on the wire at T + T_FIX + 7 byte times.

6.9 Host port
-------------

Port 8 sends frames from host memory into the ingress and writes received
frames to host memory. It has three transmit rings and three receive rings,
one per class (TT, RC, BE), each a ring of 32-byte descriptors in host
memory with the registers of section 11.14.

On transmit, the host fills descriptors and advances the ring's producer
index. The host port fetches each frame and presents it to the ingress like a
received frame, with the local time and the monotonic count of entry as its
timestamps, and advances the consumer index once the last data of the frame
has arrived. Port 8 counts each frame that it presents as received
(CNT_RX_FRAMES), with L taken as its stored length plus 4 in the RX byte
count. The rings are served TT first, then RC, then BE, one frame at a time.
A frame may start at any byte address. A host frame must be 60 to 9,212 bytes
(FCS excluded). The FCS is added on every network port that sends it.

A transmit descriptor whose length is outside 60 to 9,212 is not sent. The
consumer index advances past it, HOST_IRQ_CAUSE.LEN_ERROR and the ring's
completion bit are set, CNT_RX_LEN_ERR counts at port 8, and FAULT_HOST_LEN
is logged (port 8, VL 0).

On receive, frames are taken from port 8's queues in the order of section 6.1
without any schedule or guard band. The TT queue limit and the staleness and
length checks of TT frames do not apply at port 8. Each frame is written to
the buffer of the next free descriptor of its class's receive ring, and the
descriptor is written back with the frame length, the ingress port, the VL and
the SFD timestamp. The frame may start at any byte address. Its bytes are
written to the buffer as they arrive, and it takes the descriptor once its
last word has arrived, which is when its write to host memory has begun. Port
8 counts the frame as sent (CNT_TX_FRAMES), with L taken as its stored length
plus 4, when the write-back has been answered. At most eight frames are
being written at a time, each from its first word until its write-back has
been answered or it is released.

A receive ring takes frames while it is active and has a free descriptor. A
descriptor is free when the host has posted it and no frame has taken it, so
the ring has none when PROD equals its next descriptor. The next descriptor is
CONS plus the frames of the ring whose write has begun and not yet completed,
or CONS itself once the ring has stopped. This holds while a descriptor fetch
waits for its answer and while the ring waits to restart. A descriptor that a
frame is being written to stays free until the frame takes it. While a class's
receive ring does not take frames, port 8 releases that class's frames as it
takes them and counts them CNT_DROP_HOST_RING. A stalled host therefore does
not block the switch. While the ring takes frames, a frame for which no
descriptor has been fetched yet waits at port 8 until one has been, however
long the fetch takes, and every frame that port 8 takes after it and does not
release waits as well.

The receive ring of each class is given in the table below.

===== ==================
Class Receive ring
===== ==================
TT    3 (TT)
SYNC  3 (TT)
RC    4 (RC)
BE    5 (BE)
===== ==================

The write-back writes the whole descriptor. Its VL field is 0 for a BE
frame, and bits that hold no field are written as 0. The consumer index of a
receive ring passes a descriptor only after the write responses of the
frame's data and of its descriptor have arrived, so every descriptor below
CONS is complete when the host reads CONS. The HOST_IRQ_CAUSE bit of a ring
is set when its consumer index advances. Writes to a receive buffer carry
strobes only for the bytes of the frame.

Port 8 sees a change of a ring one core cycle late. A write of PROD, RING_CTRL
or HOST_CTRL that lets a ring take frames applies to every frame that port 8
takes once the write has been answered. A frame that port 8 took while its
ring took frames is released, and also counted CNT_DROP_HOST_RING, if its ring
no longer takes frames when the frame's first word reaches the host port
(another frame took the last free descriptor, or the ring stopped or its
ENABLE bit was cleared), or if the ring stops or its ENABLE bit is cleared
before the frame takes its descriptor. So is a frame longer than the posted
buffer. Each of these frames may have written part of the buffer, up to its
size, before it is dropped. A frame that the egress ends with an error is
dropped and not counted here.

When port 8 goes link down, the frames whose write has begun complete as
section 6.6 gives. A frame that port 8 has begun to take and whose write has
not begun is the frame in flight of section 6.6, counted CNT_DROP_DRAIN, even
if all of it has reached the host port. Part of it may already have been
written to the buffer of its ring's next descriptor.

An AXI response other than OKAY stops the ring concerned, logs FAULT_AXI_ERROR
(port 8, VL 0), and sets IRQ_CAUSE.HOST through HOST_IRQ_CAUSE. The consumer
index does not pass the descriptor whose transfer failed, and clearing
STOPPED restarts the ring at the descriptor at CONS once the frames of the
ring already started have finished. The descriptors fetched ahead are
dropped and fetched again.

On a transmit ring the frame is not forwarded, and neither is any later frame
of that ring already started. Each of them still enters the ingress but ends
with an error, and it is dropped there and counted CNT_RX_CODE_ERR at port 8.
The restarted ring reads the descriptors and the frames again.

On a receive ring the frame is lost and counted CNT_DROP_HOST_RING, and so is
every later frame of that ring whose write had already begun. Their
descriptors are used again after the restart. A descriptor beyond CONS may
nevertheless have been written back, because the write-back of a later frame
can be under way when the error arrives.

A ring is active while HOST_CTRL.ENABLE, its ENABLE bit and a valid SIZE are
set and it is not stopped. An inactive ring fetches no descriptor and starts
no frame. Frames it had already started (on a receive ring, those whose write
has begun) complete normally, and the descriptors it fetched ahead are
dropped and fetched again from the consumer index when it becomes active.

7 Errors
========

Every error case, its outcome, its counter and its fault code are listed in
the table below. The counter column gives the nk_cnt_e name and number and
the port at which it counts (in: ingress port, out: egress port). A fault
record holds the code, the port and the VL (0 when the case has no VL).

=== ========================== =============================== ================== ======================
ID  Case                       Outcome                         Counter            Fault code
=== ========================== =============================== ================== ======================
E1  FCS error                  Frame dropped, cells freed.     RX_FCS_ERR 1, in   none
E2  Runt, or frame over 9,216  Frame dropped, cells freed.     RX_LEN_ERR 2, in   none
    bytes (truncated)
E3  XGMII error character,     Frame dropped, cells freed.     RX_CODE_ERR 3, in  none
    GMII RX_ER, or frame cut
    by an RX reset
E4  Crossing FIFO overflow     Frame truncated and dropped,    RX_OVERFLOW 4, in  none
                               or dropped whole at its SFD.
E5  DA[15:12] not zero on a    Dropped.                        DROP_VL 5, in      FAULT_VL_DA 0x03
    critical frame
E6  Unknown or invalid VL      Dropped.                        DROP_VL 5, in      FAULT_VL_UNKNOWN 0x01
E7  VL on the wrong ingress    Dropped.                        DROP_VL 5, in      FAULT_VL_PORT 0x02
    port
E8  Sync payload disagrees     Dropped, not used by the sync   DROP_VL 5, in      FAULT_SYNC_PAYLOAD
    with its VL                unit.                                              0x0C
E9  BE frame, ingress port     Dropped.                        DROP_VLAN 6, in    none
    not in the VID
E10 TT frame outside its       Dropped, per-VL window count.   DROP_WINDOW 7, in  FAULT_TT_WINDOW 0x04
    acceptance window
E11 RC frame earlier than its  Dropped, per-VL policing        DROP_POLICE 8, in  none
    gap and jitter allow       count.
E12 Class quota reached        Rest of the frame discarded,    DROP_QUOTA 9, in   FAULT_QUOTA_TT 0x05
                               cells freed.                                       (TT, sync),
                                                                                  FAULT_QUOTA_RC 0x06
                                                                                  (RC), none (BE)
E13 Empty mask at verdict, or  Dropped, or freed at commit.    DROP_NO_DEST 10,   none
    no port takes the frame                                    in
    at commit
E14 Port over its backlog      That port's copy not enqueued.  DROP_BACKLOG 11,   none
    limit at commit                                            out
E15 Port link down at commit   That port's copy not enqueued.  DROP_LINK 12, out  none
E16 TT frame, dispatch         That port's copy not enqueued.  DROP_TT_STOP 13,   none
    inactive at commit                                         out
E17 TT queue at its tt_limit   That port's copy refused and    DROP_TT_LIMIT 14,  FAULT_TT_LIMIT 0x0A
                               released.                       out
E18 TT head older than one     Dropped at the staging          DROP_TT_LATE 15,   FAULT_TT_STALE 0x09
    cycle at its window        instant.                        out
E19 TT head longer than its    Dropped at the staging          DROP_TT_LATE 15,   FAULT_TT_LONG 0x08
    window                     instant.                        out
E20 Untimed head longer than   Dropped.                        DROP_GUARD 16, out none
    the usable gap (6.4)
E21 Link down or port reset    Frame in flight aborted with    DROP_DRAIN 17, out none
    with frames held           an error, FIFOs flushed,
                               queues drained.
E22 TT dispatch stops          TT queues drained.              DROP_DRAIN 17, out none
E23 SECDED double error        Frame ended with an error on    TX_ECC_ABORT 19,   FAULT_ECC_DOUBLE 0x07
                               the wire.                       out
E24 Host RX ring stopped or    That class's frames to port 8   DROP_HOST_RING 20, none
    out of descriptors         released.                       out
E25 Frame before INIT_DONE,    Dropped.                        DROP_NOT_READY 21, none
    or on a disabled port                                      in
E26 Schedule entry out of      Entry skipped every cycle.      none               FAULT_SCHED_ORDER
    order                                                                         0x0B
E27 Sync frame outside its     Counted in SYNC_OUTSIDE, not    none               FAULT_SYNC_WINDOW
    acceptance window          used for correction, input to                      0x0F
                               clique detection.
E28 AXI error response on the  Ring stopped, interrupt.        none               FAULT_AXI_ERROR 0x0D
    DMA master
E29 Quota write would sum      Write refused with SLVERR,      none               FAULT_QUOTA_CONFIG
    above NUM_CELLS            QUOTA_STATUS[0] set.                               0x0E
E30 Host transmit descriptor   Descriptor skipped, interrupt.  RX_LEN_ERR 2, in   FAULT_HOST_LEN 0x10
    length outside 60 to
    9,212
E31 Unit register access not   Access ended with SLVERR        none               FAULT_CSR_TIMEOUT
    answered in time           (section 3.3).                                     0x11
=== ========================== =============================== ================== ======================

The port of a fault record is the port at which the case is counted (the
schedule's port for E26, the ingress port for E27, port 8 for E28 and E30,
port 0 for E29). Its VL is the frame's VL, or 0 for a BE frame, for E23, or
for a case without a VL (the VL of the first entry skipped for E26). For E31
the port field holds the number of the unit that did not answer, as listed in
the table below, and the VL is 0.

====== ===========
Number Unit
====== ===========
0      nk_time
1      nk_sync
2      nk_lookup
3      nk_ingress
4      nk_hostport
5      nk_sched
====== ===========

Counter numbers not listed are CNT_RX_FRAMES (0), CNT_TX_FRAMES (18) and the
link fault counters CNT_LOCAL_FAULT (22) and CNT_REMOTE_FAULT (23) of section
3.6. A frame dropped at the ingress (E1 to E13 at verdict, E25, E30) is
counted at the ingress port alone. A frame that its verdict drops and that
then ends with a MAC error counts both. A committed frame is counted once at
every port that pruned, refused, dropped, drained or sent it. A sync frame
outside its acceptance window (E27) is still forwarded.

8 Time base
===========

8.1 Local time
--------------

Local time is 64 bits of ns and a 32-bit fraction, and resets to 0. Every
core cycle adds the nominal increment 0x1_AAAA_AAAB (in 2^-32 ns, about
1.667 ns), plus the rate correction RATE, plus the current slew step. All
readers see one registered value, and a read of TIME_NS_LO returns a
consistent 96-bit value through the latch of section 11.11.

The rate correction is a signed number of 2^-32 ns per cycle, limited to
+/-0x369D03 (+/-500 ppm of the nominal increment). A write or a correction
beyond the limit is saturated to it.

8.2 Slew and step
-----------------

An offset correction is slewed. While the remaining offset R (signed, whole
ns) is not zero, SLEW_LIMIT (2^-32 ns) is added to or subtracted from every
increment, and local time does not jump while synchronized. The slew stops
when the last ns of R has been moved, so the total moved is R plus less than
one slew step. A new correction replaces R. SLEW_LIMIT
is at most 0x1AAAAA (244 ppm), the value that the guard band margin assumes,
and a larger write is saturated to it.

A step adds a signed number of ns to local time in one cycle, leaving the
fraction unchanged. It is used only when the node integrates (section 9.4) or
when the host writes STEP_HI. A step waits until no port holds a staged timed
frame, because a launch instant must not move under a staged frame. A forward
step also waits until every port's wire is clear for it (section 6.4), because
it moves every later window closer to the frames already chosen. A step is
applied no sooner than 16 core cycles after the previous one, so that at most
one step falls between an SFD and its receive timestamp (section 6.5).
TIME_STATUS.STEP_PENDING is set while it waits. A new request replaces one that
waits, also when it arrives in the core cycle in which the waiting one would have
been applied. A request that arrives after a step has been applied is a new step.
After a step the schedules catch up as described in
section 10.4.

8.3 Monotonic count
-------------------

The monotonic count advances by the nominal increment plus RATE every cycle,
and is not slewed or stepped. It resets to 0. Every received frame is
stamped with both local time and the monotonic count. RC policing and the
residence time of sync frames use the monotonic count.

9 Synchronization protocol
==========================

The protocol is the project's own and claims no compliance with any
time-triggered Ethernet standard. Sync masters are end systems that send
integration frames at the start of every integration cycle. Throughout this
section a sync frame is sent at the instant its SFD leaves the sender's pins,
and a node's own frames are launched earlier by the latency of section 6.3.
One switch is the compression master (CM), which forms a fault-tolerant
midpoint from the masters' frames and sends a compressed frame. Every other
switch is a sync client (SC). The CM's clock is the network's reference, and
every other node corrects its local time from the compressed frame.

9.1 Sync frame format
---------------------

A sync frame is an untagged critical frame of 64 bytes (L) with EtherType
0x88B5, the IEEE local experimental EtherType. Its fields are listed in the
table below. Byte offsets count from the first DA byte, and every field lies
in the first cell.

====== ====== ================== ==============================================
Offset Bytes  Field              Content
====== ====== ================== ==============================================
0      6      DA                 {CT_MARKER, 4'h0, VL}
6      6      SA                 Sender's address.
12     2      EtherType          0x88B5
14     1      Type               1 IN (integration), 2 CS (cold start), 3 CA
                                 (cold-start acknowledge), 4 CP (compressed).
15     1      Master index       Bits [2:0], sender's master index. Bits [7:3]
                                 are zero.
16     2      Integration cycle  Cycle number, wraps at 65,536.
18     1      Membership         Bit i set when master i is counted.
19     1      Reserved           Zero.
20     8      Transparent clock  Unsigned, 2^-16 ns.
28     32     Padding            Zero.
====== ====== ================== ==============================================

The sender sets the transparent clock to 0.

9.2 Virtual links, checks and transparent clock
-----------------------------------------------

Each master sends on a VL of its own. The CM sends its CA and CP frames on
another VL (CP_VL), with master index 0, and the sync_master field of that VL
is 0. These VLs have class SYNC in the VL table of every switch, with the
expected ingress port and egress mask of the network's tree, which keeps sync
frames from looping. A sync frame is dropped (E8) when its VL entry's
sync_master differs from the master index byte, when the bit of its type is
clear in sync_types ([0] IN, [1] CS, [2] CA, [3] CP), when the type is not 1
to 4, when it is tagged, or when its EtherType is not 0x88B5. A faulty master
can therefore speak only on its own VL and only with its allowed types.

A sync frame that passes these checks is taken by the synchronization unit
whatever its egress mask. A VL that ends at a node (a master's VL at the CM)
has an empty mask there, so the frame is also counted CNT_DROP_NO_DEST.

A node that receives a sync frame adds its ingress port's CABLE_DELAY to the
transparent clock before it uses or forwards the frame. A switch that forwards
a sync frame also adds its residence time, the monotonic count at the SFD out
minus the monotonic SFD timestamp in. The SFD out is the launch instant plus
T_FIX plus 7 byte times. The patched field is written as the first cell
passes to the transmit FIFO, before the MAC computes the FCS. With
EN_RESIDENCE clear neither value is added to the forwarded frame.

The SFD out is converted to the monotonic count with the difference of local
time and the monotonic count at the moment the first word is patched, which
is up to L_TT before the launch. A slew in between is not included, which
is at most 0.25 ns. The field is added modulo 2^64 and the sum is written
big-endian in bytes 20 to 27. A generated frame leaves with a transparent
clock of 0.

The permanence point of a received sync frame is its local SFD timestamp
minus its transparent clock (cable delay included) plus MAX_TX_DELAY. Frames
sent at one instant become permanent at one instant whatever their path.

9.3 Compression and correction
------------------------------

Integration cycle n starts at local time n x SYNC_PERIOD, and its cycle
number is n mod 65,536. Every node therefore derives its cycles from local
time alone, and nodes whose local times agree also agree on the cycle
number. The expected instants of cycle n are listed in the table below.

========== ============================================ =================
Instant    Local time                                   Frames
========== ============================================ =================
E          n x SYNC_PERIOD + MAX_TX_DELAY               IN, CS
E_cp       n x SYNC_PERIOD + 2 x MAX_TX_DELAY +         CA, CP
           COMP_DELAY
========== ============================================ =================

The cycle n of a received frame is the cycle whose number equals the
frame's integration cycle field and which lies nearest to the cycle that the
node is collecting. The frame's deviation is its permanence point minus the
expected instant of that cycle for its type, at 2^-16 ns.

A node collects the frames of one cycle at a time. The collection of cycle c
closes when local time reaches E + ACC_WINDOW + 1,000 ns of cycle c on the CM,
and E_cp + ACC_WINDOW + 1,000 ns on a client, and the rules of section 9.4 are
then applied once. The CM takes IN and CS frames and a client takes CP frames.
Every other type is ignored by the node, although it is still forwarded. Only
the first frame of each master index in a collection is used. A later frame of
a master is not used, and one outside the window still counts SYNC_OUTSIDE and
logs FAULT_SYNC_WINDOW. A CS frame received while the CM is not in COLDSTART
is ignored and is not its master's first frame.

Each collection is closed once, and collections are closed in the order of
their cycles. After a step, the collection open is the later of two: the
first collection whose close lies ahead of local time, and the collection
after the last one closed. Cycles are compared by n, not by their cycle
number, so the rule holds for a step of any size. A step back across any
number of closes therefore keeps the collection that was open, and a step
forward skips the closes it passes. A collection whose close a forward step
skipped opens again after a step back to before its close, provided that no
later collection has been closed.

A SYNC_PERIOD write of a value other than the one in force numbers the cycles
afresh, also when it returns to an earlier value, and the collection open
after it is the first whose close at the new period lies ahead, whatever was
closed before the write. A write of the value in force leaves the numbering
and the last close as they were. INTEG_CYCLE shows the number of the
collection now open, which advances at each close. A step or a SYNC_PERIOD
write that takes effect while a collection is being closed, in the few core
cycles between its close and the application of the rules of section 9.4,
drops that collection with its frames, and its rules are not applied.

A frame is inside the acceptance window when its cycle field equals c and
its deviation lies within +/-ACC_WINDOW, so a frame of a cycle number out of
step with c is outside. While the node is in TENTATIVE or SYNC, every IN
frame taken by the CM, and every CP taken by a client, that is not inside
counts SYNC_OUTSIDE and logs FAULT_SYNC_WINDOW with its ingress port and VL.
The records are not paced, so one that finds the unit's place in the fault
log occupied is lost (section 11.2). In INTEGRATE and COLDSTART no frame is
counted outside.

The CM takes every IN permanence point inside the window, and sorts the
deviations d_i. With n values and k from SYNC_K, the midpoint is the mean
of the (k+1)-th smallest and the (k+1)-th largest deviation, kept at 2^-16 ns
and rounded up (toward plus infinity) where it ends in half a unit. The
midpoint is formed only when n is at least 2k + 1.

The CM's clock is the time and rate reference of the network. In SYNC the
CM makes no correction of its own, so it never slews and never writes RATE,
whatever SYNC_CTRL.RATE_EN. It sends its CP at local time E + COMP_DELAY of
every collection, with the membership vector naming every master inside the
window, and keeps the RATE of reset or of the host's last write. Masters and
clients correct their offset and rate toward the CP. The midpoint therefore
never moves the network's time. It feeds a bias estimate B (signed, at 2^-16
ns), a running mean of the midpoint that is shown in SYNC_BIAS.

B is kept as follows. It is cleared, together with a count of the full
collections (section 9.4) taken in SYNC, by every step of local time (by the
unit or by the host), by every change of state and by a collection that
joins a larger clique. The collection that enters SYNC leaves the count at
0. The first full collection in SYNC raises the count to 1. The second loads
B with its midpoint and raises the count to 2, and every later full
collection sets B to B + (midpoint - B) >>> 6 (an arithmetic shift at 2^-16
ns), limited to +/-ACC_WINDOW. A collection that forms no midpoint leaves B
unchanged.

A CM that corrected its clock toward the midpoint would close a second loop
through the masters, whose common part nothing holds. A timing error common
to the masters' paths (a launch instant, a receive timestamp, a transparent
clock or a cable-delay register) would then return in every midpoint and
carry the network's time along, and the launch error of every CP would make
the common rate walk. Because the CM follows nobody, such an error leaves
each master and client a constant offset from the CM (the error of its own
CP path), and B shows the error of the IN paths. A CABLE_DELAY register 20
ns below its cable, for example, moves the nodes behind it by 20 ns per hop
and leaves every rate where it was. A faulty master cannot move the
network's time either, because its frames only enter B and the rules of
sections 9.4 and 9.5.

A client makes a rate correction while SYNC_CTRL.RATE_EN is set, in every
collection that begins in SYNC and takes a CP inside the window. With the
correction o in 2^-16 ns and L the position of the highest set bit of
SYNC_PERIOD, the unit adds (o x 2^13) / 2^L, shifted arithmetically and
limited to +/-2^19 (73 ppm), to its rate value, saturates the sum at
+/-0x369D03 and writes it to RATE. This gain removes 0.07 to 0.15 of a rate
error per cycle (0.09 at 20 us), so that a rate error of 200 ppm falls
below 1 ppm within about 60 cycles, while an error of 1 ns in one CP moves
the rate by 4.6 ppm at 20 us. The rate value starts at 0 after reset and is
kept across state changes.

A master must correct its rate with a gain of the same order. The end
systems of the test network add 1/8 of each CP offset divided by
SYNC_PERIOD to their rate. A gain near 1/2 would make every master's rate
follow the launch error of each CP, which is common to all masters, and the
mean rate of the network would then swing by about 100 ppm from cycle to
cycle. With these gains the mean rate of the nodes stays within a few tens
of ppm of the CM's oscillator, inside the oscillators' own +/-100 ppm.

Steps are requested through the time base and may wait for staged timed
frames (section 8.2). After any step, including one written by the host,
and after a write of SYNC_PERIOD, the node derives its cycle from local time
again within 100 core cycles and ignores sync frames received meanwhile.

9.4 States
----------

Every node is in one of the states INTEGRATE, COLDSTART (CM only), TENTATIVE
(masters and CM) and SYNC, shown for the chip in SYNC_STATUS. Counts of time
below are integration cycles, and the thresholds and timeouts are the fields
of SYNC_THRESH and SYNC_TIMERS. A step below moves local time so that the
permanence point of the frame taken, or the mean of the CM's group, falls
where a frame of that type is expected, and takes its integration cycle
number. CA and CP frames are sent at the same point of the cycle and are both
expected at E_cp.

A master (an end system, modelled by the testbench) behaves as follows:

* INTEGRATE. It listens. A CP with at least INTEGRATE_THRESH members makes it
  step and enter SYNC. A CA makes it step and enter TENTATIVE. After
  LISTEN_TIMEOUT cycles without either it sends a CS frame and starts to
  listen again.
* TENTATIVE. It sends IN frames. A CP in its own time base with at least
  SYNC_THRESH members makes it enter SYNC. A further CA makes it step again.
  After TENTATIVE_TIMEOUT cycles without either it returns to INTEGRATE.
* SYNC. It sends IN frames and follows the clique rules of section 9.5.

The compression master behaves as follows:

* INTEGRATE. IN frames of at least INTEGRATE_THRESH masters that agree on one
  time base make it step to that time base, enter SYNC and send a CP. After
  LISTEN_TIMEOUT cycles without them it enters COLDSTART.
* COLDSTART. The first CS frame opens a window of CS_WINDOW cycles. CS frames
  of at least COLDSTART_THRESH distinct masters (distinct VLs) in that window
  make it send a CA, which sets a new time base, and enter TENTATIVE. A window
  that closes short of the threshold is discarded. One faulty master therefore
  cannot start a cluster alone. IN frames of a running cluster are still taken
  as in INTEGRATE.
* TENTATIVE. It sends no CP. IN frames of at least SYNC_THRESH masters in its
  own time base make it enter SYNC and send a CP. After TENTATIVE_TIMEOUT
  cycles without them it returns to COLDSTART.
* SYNC. It forms the midpoint and sends a CP every cycle, and follows the
  clique rules.

IN frames agree when their deviations lie within a span of ACC_WINDOW. The
CM steps to the mean of the smallest and largest deviation of the largest
agreeing group (either, on a tie), rounded as the midpoint is.

A client switch behaves as a master that sends nothing and ignores CA
frames. It is therefore only in INTEGRATE or SYNC. In INTEGRATE it takes the
first CP of a collection that has at least INTEGRATE_THRESH members,
whatever its deviation and cycle number, steps by E_cp minus its permanence
point rounded to the nearest ns, and enters SYNC with the CP's membership.

The rules are applied once per collection, in the order of the model of
section 9.6, and the timers count collections as listed in the table below.

================== ===========================================================
State              Rule
================== ===========================================================
INTEGRATE (CM)     A group of at least INTEGRATE_THRESH agreeing IN frames
                   makes the CM step and enter SYNC. Otherwise the timer,
                   loaded with LISTEN_TIMEOUT on entry, counts down, and a
                   collection that finds it at 0 enters COLDSTART.
COLDSTART          The group rule of INTEGRATE is applied first. CS frames are
                   taken only in COLDSTART. The collection that takes the
                   first CS frame opens the window with CS_WINDOW collections
                   left, counting itself. When the distinct masters seen
                   reach COLDSTART_THRESH the CM sends a CA and enters
                   TENTATIVE. Otherwise the count left drops by one at every
                   close, and the masters seen are cleared when it reaches 0.
TENTATIVE          A full collection of IN frames inside the window makes
                   the CM enter SYNC and send a CP. Otherwise the timer, loaded
                   with TENTATIVE_TIMEOUT on entry, counts down, and a
                   collection that finds it at 0 returns to COLDSTART.
SYNC               Section 9.5.
================== ===========================================================

The CA is sent at E + COMP_DELAY of the collection that reached the
threshold, carries its cycle number and names the CS masters seen, and the
CM keeps its own time base. When the CM steps (from INTEGRATE, COLDSTART or
by the clique rule), it sends the CP of the group's cycle once the step has
been applied, at E + COMP_DELAY of that cycle in the new time base, naming
the group's masters.

SYNC_STATUS shows the members of the last collection in which the rules
took a count. For the CM it is the IN frames inside the window in TENTATIVE
and SYNC, also when they are too few to form a midpoint, or the group that
it stepped to. For a client it is the membership of the CP taken, or 0 for a
collection in SYNC without one.

A collection is full when its count can carry a fault-tolerant midpoint. For
the CM that is a count of at least 2 x SYNC_K + 1 and at least SYNC_THRESH
agreeing masters (IN frames inside the window, or the group that it stepped
to). For a client it is a count of at least SYNC_THRESH. Only a full
collection counts toward SYNCED and clears the failure count of section
9.5.

LAST_CORRECTION holds the last slew offset or step requested by the unit, in
ns, saturated to 32 bits.

While SYNC_CTRL.ENABLE is clear the unit is in INTEGRATE, sends nothing and
makes no correction. A write of SYNC_CTRL that changes ENABLE or CM returns
the unit to INTEGRATE and restarts its timers, and is not counted in
REINTEGRATIONS. The collection open when ENABLE is set is the first one that
the timers count.

The masters' VLs carry IN and CS frames, and the CP VL carries CA and CP
frames. The VL table sets sync_types to match, and any other type on a VL is
dropped (E8).

Three rules on the settings keep one faulty master from starting or joining a
cluster alone, and keep correct masters from missing each other. They are
enforced on writes to SYNC_THRESH and SYNC_TIMERS, and a write that breaks
one is refused with SLVERR and leaves the register unchanged:

* COLDSTART_THRESH is at least 2.
* INTEGRATE_THRESH is at least 2.
* CS_WINDOW is at least LISTEN_TIMEOUT + 1.

A fourth rule keeps the CM from entering SYNC on fewer masters than a
midpoint needs: SYNC_THRESH is at least 2 x SYNC_K + 1. It is enforced on
writes to both SYNC_THRESH and SYNC_K, in the same way. A SYNC_THRESH write
with a smaller SYNC_THRESH field, and a SYNC_K write of a k for which the
present SYNC_THRESH is too small, are refused. To raise k, SYNC_THRESH is
therefore written first. The reset values (k of 0, SYNC_THRESH of 2) meet
the rule. The startup model of section 9.6 leaves out k and the midpoint,
so this rule has no variant there.

A node reports itself synchronized (SYNC_STATUS.SYNCED) only while it is in
SYNC and its last collection was full. TT dispatch and sync windows need
SYNCED unless CTRL.FREE_RUN is set. Every change of state sets
IRQ_CAUSE.SYNC.

9.5 Clique detection
--------------------

A node in SYNC counts, once per integration cycle, the members of the CP it
takes inside its acceptance window (for the CM, the IN frames inside its
window). A cycle without such a CP counts zero members. The failure count
is cleared by a full collection (section 9.4) and incremented by any other
cycle. When it reaches CLIQUE_CYCLES the node returns to
INTEGRATE, makes no correction in that collection, and the CM sends no CP in
it. Each return counts REINTEGRATIONS.

A CP outside the acceptance window whose membership is larger than the node's
own count and at least INTEGRATE_THRESH makes the node step to the CP's time
base and stay in SYNC. The node thereby joins the larger clique. The CM does
the same for IN frames outside its window that agree on one time base.

The own count compared is, for the CM, the IN frames inside its window in
the same collection. For a client it is the members of a CP taken inside the
window in the same collection, or else the count of the previous
collection. A collection that joins a larger clique clears the failure
count.

9.6 Startup model
-----------------

The rules of sections 9.4 and 9.5 are checked by the startup model, run by
``make model``. It has three correct masters, one faulty master, a CM and a
client, with the reset values of SYNC_THRESH and SYNC_TIMERS. The faulty
master may send IN, CS, CA or CP frames with any time base on its own VL in
any cycle, or stay silent for a whole run. The model checks the properties
below.

* Once the synchronized nodes agree on one time base, they do not split.
* A node reports SYNCED only with at least SYNC_THRESH members in its last CP
  (for the CM, its last midpoint), of which at least SYNC_THRESH - 1 are
  correct.
* No cluster is started, and no node integrates, on frames of the faulty
  master alone.
* From every reachable state all correct nodes can still reach
  synchronization on one time base, also when the faulty master is silent.
* No state is stuck, other than a synchronized cluster that repeats itself.

Each of the three rules on the settings has a variant of the model that
breaks it and must fail, and each becomes a directed test of the
synchronization unit. The model abstracts time to integration cycles and a
time base to a phase number, and a frame is inside the acceptance window when
sender and receiver share the phase. It leaves out clock values and the
midpoint arithmetic, frame loss, more than one faulty node, a faulty CM, more
than one switch between the masters and the CM, and the order of frames
within one cycle.

9.7 Generated frames and timing limits
--------------------------------------

The CM offers each CA and CP to the egress of every port set in SYNC_PORTS
at once, and holds it until each of them has taken it. The frame carries
its type, cycle number, membership vector and launch instant, with VL
CP_VL, SA {SRC_MAC_HI, SRC_MAC_LO}, master index 0 and a transparent clock
of 0. A frame that falls due while the previous one is still offered is not
sent, and neither is a frame whose launch instant is less than 200 ns
ahead when it falls due. A client sends nothing.

The settings must meet the limits below, which are not checked. The first
keeps the frames of one cycle out of the previous collection, and the
second leaves the egress at least 1,000 ns to stage a CP offered at the
close.

* MAX_TX_DELAY + 2 x ACC_WINDOW + 1,000 ns is less than SYNC_PERIOD.
* COMP_DELAY is at least 2 x ACC_WINDOW + 2,500 ns.

10 Schedules
============

10.1 Entries and banks
----------------------

Each network port has a schedule of two banks of up to SCHED_DEPTH entries.
An entry is a window with an offset in the cycle, a length and a VL, and a
SYNC bit that makes it a sync window for any sync frame. A bank also has its
own cycle length (10 us to 1 s) and entry count. Entries must be in
increasing offset order. An entry whose offset is not above the offset of
the last entry that was not skipped, or not below the cycle length, is skipped in every cycle and
FAULT_SCHED_ORDER is logged once per swap or start, with the VL of the first
entry skipped. Windows must not overlap.
The first entry is checked against the cycle length only. ORDER_ERRORS counts
every skip, so an entry out of order counts once in every cycle.

The longest gap of a bank, which the guard band uses (section 6.4), is found
by a scan of the bank that starts after every accepted write to its entries,
its CYCLE_LEN or its ENTRIES. The scan reads one entry per core cycle, skips
entries by the order rule above and includes the gap across the cycle
boundary. It ends at most ENTRIES + 9 core cycles after the last write to the
bank, plus one cycle for each table read of the bank meanwhile. A write of
SCHED_CTRL or SCHED_SWAP waits until the scans of both banks of its port have
ended, so the longest gap of a bank is known whenever the bank is active. A
bank without a usable entry has no gap limit, and overlapping windows give a
gap of 0.

10.2 Cycles and dispatch
------------------------

The schedule starts at START when SCHED_CTRL.ENABLE is set, and each cycle
starts where the previous one ended. If START has already passed, the
scheduler catches up as after a step (section 10.4). While the schedule is
stopped, SCHED_SWAP changes the active bank at once. A window fires once, when
local time reaches its start, and each entry is consumed once per cycle. A
slewed correction that moves local time across a window start therefore
neither misses nor repeats a frame. The scheduler looks ahead across the cycle
boundary and into the next bank, and an entry at offset 0 therefore launches
on time.

The schedule runs from the write that sets ENABLE, and SCHED_STATUS shows it
running from then on. Its first cycle starts at START. The windows of that
cycle are offered to the egress ahead of START like those of any next cycle,
and TT frames for them are queued. Until the first cycle starts, the port has
no current cycle, so a TT frame checked against its acceptance window is
outside. CYCLE_COUNT and CYCLE_START keep their values until then (0 after a
core reset). CYCLE_COUNT is 0 in the first cycle, or the number of cycles
caught up when START has already passed. Clearing ENABLE stops the schedule
at once and applies a pending swap.

10.3 Swap
---------

The host writes the inactive bank and writes SCHED_SWAP. The swap takes
effect at the first cycle boundary B with B - t_req >= T_LOOKAHEAD +
W_max, where t_req is the local time of the request and W_max is the wire
time of a 9,216-byte frame (7,391.2 ns on XGMII, 73,888 ns on GMII). An
untimed frame admitted against the old bank then ends before the new bank's
first window. From B the new bank and its cycle length are used, and
IRQ_CAUSE.SCHED is set. T_LOOKAHEAD is 1,000 ns, equal to L_TT. Writes to
the active bank, and to the inactive bank while a swap is pending, are
refused with SLVERR.

The request time t_req is the local time at which the scheduler applies the
SCHED_SWAP write, a few core cycles after the write reaches the chip. A
further SCHED_SWAP write while a swap is pending is ignored. A swap that
acts at once, while the schedule is stopped or when clearing ENABLE applies
a pending swap, also sets IRQ_CAUSE.SCHED.

10.4 After a step
-----------------

After a step the scheduler dispatches nothing until it has found the cycle
that contains the new local time. It measures the distance from the start of
its current cycle (or from START) to local time. A distance of two cycle
lengths or more is divided by the cycle length, one quotient bit per core
cycle and 51 in all, and the cycle start and CYCLE_COUNT move by the
quotient. A distance of less than two cycle lengths, and a boundary that
local time passes during the division, is caught up one cycle per core
cycle. Windows in the skipped cycles are not sent. CYCLE_COUNT and
CYCLE_START keep their values during a catch-up and show the cycle reached
once it ends.

The walk of the reached cycle then starts at the last window that has
started when the catch-up ends, found by a binary search of the active bank
with one entry read per step (12 reads for SCHED_DEPTH = 4,096). The earlier
windows of the cycle have ended and are not offered. That window is offered
when the step passed its start, so that the egress keeps the wire reserved
to its end (section 6.4). The windows after it are offered in start order,
apart from those that a backward step must not repeat (see below).

The first window after a step is offered no later than L_CATCH = 128 core
cycles after the core cycle in which the step is applied, plus one core
cycle for each table read of the port meanwhile, whatever the size of the
step, the cycle length and the number of entries. When the windows of the
bank start at least 100 ns apart and each is taken in the core cycle in
which it is offered, the first window that starts L_CATCH core cycles or
more after the step is also offered by then. These bounds hold for a bank in
which no entry is skipped (section 10.1). A bank whose offsets do not
increase from entry to entry is walked from its first entry, one entry per
core cycle, and its first window can come later.

Local time before a step is its value in the last core cycle before the
stepped time shows. A window whose start it has reached has fired, and no
step, forward or backward, offers that window again. A forward step that
moves local time past the start of a window skips that window, also when the
window lies in the cycle that contains the new local time. Its frame stays at
the head of its queue for the next window of its VL, where the staleness
check of section 6.2 applies.

A forward step can also pass the staging instant of a window without passing
its start, or drop a window that the egress took before the step with an empty
queue (section 6.4). The egress takes such a window once the catch-up has
ended and examines its heads as section 6.2 describes. Let t_s be local time
just after the step and L_STEP = 400 ns. A TT window that starts before t_s +
L_STEP sends no frame. It stays reserved, and its heads stay queued for the
VL's next window, where the staleness check applies. No fault is logged and
nothing is counted. A TT window that starts at t_s + L_STEP + 12 ns or later
is staged and launched at its start like any other, and either outcome is
correct for a window that starts in the 12 ns between. The head staged is the
head when the egress examines the window, which can be a frame committed after
the step, as section 6.2 allows for every frame committed less than L_TT
before the window start.

A backward step does not repeat a window that has already fired, and it does
not offer again a window that the egress has taken, which stays reserved there
(section 6.4). Each entry fires again only in the next cycle, when local time
reaches its start.

A backward step therefore leaves the current cycle and the next window where
they are, and CYCLE_COUNT does not count down. A forward step that still
leaves local time before the start of the current cycle changes neither. A
forward step past that start skips only the windows whose start it passes, and
a window that fired before the backward step is not offered again. After a
backward step the scheduler measures local time against the current cycle
again and offers no window for a few core cycles, but the current and
previous cycles stay known unless local time reaches the next boundary
meanwhile. While a catch-up runs the port has no current cycle, and after it
the previous cycle is unknown until the next boundary, so a TT frame stamped
before the start of the reached cycle is outside. A swap that is pending at a
forward step stays pending, and its t_req becomes the local time at which the
catch-up ends. A step while the schedule waits for START is measured against
START again.

11 Registers
============

11.1 Address map
----------------

The address map is listed in the table below. Registers held in nk_csr are
answered by nk_csr itself, and the registers and tables of the other units
are answered when the owning unit has served the access. Addresses inside the
blocks of nk_csr that hold no register are unmapped.

=================== ================ ===========================
Range               Block            Unit
=================== ================ ===========================
0x000000-0x00003F   Global           nk_csr
0x000100-0x00011F   Quotas           nk_csr
0x000200-0x0002FF   BLK_TIME         nk_time
0x000300-0x0003FF   BLK_SYNC         nk_sync
0x000400-0x0004FF   BLK_LOOKUP       nk_lookup
0x000500-0x0005FF   BLK_HOST         nk_hostport
0x000800-0x000FFF   BLK_SCHED        nk_sched
0x001000-0x0018FF   Per-port blocks  nk_csr
0x100000-0x11FFFF   TBL_VL           nk_lookup
0x120000-0x123FFF   TBL_VLAN         nk_lookup
0x130000-0x14FFFF   TBL_BE           nk_lookup
0x150000-0x157FFF   TBL_POLICE       nk_ingress
0x160000-0x16FFFF   TBL_VL_STATS     nk_ingress
0x200000-0x2FFFFF   TBL_SCHED        nk_sched
=================== ================ ===========================

11.2 Global registers
---------------------

The global registers are listed in the table below.

====== ============= ======= ========== ===================================================
Offset Name          Access  Reset      Description
====== ============= ======= ========== ===================================================
0x000  ID            RO      0x4E4B5454 Block identifier.
0x004  BUILD         RO      build      [0] learning, [1] host port, [2] RC policing,
                                        [3] residence, [4] statistics, [15:8] PORT_GMII,
                                        [23:16] log2(NUM_CELLS).
0x008  CTRL          RW      0          [0] FREE_RUN, TT dispatch without synchronization.
0x00C  STATUS        RO      0          [0] INIT_DONE, all table sweeps after reset done.
0x010  CT_MARKER     RW      0          Compared with DA[47:16].
0x014  IRQ_CAUSE     RW1C    0          Cause bits of section 11.15.
0x018  IRQ_MASK      RW      0          Enable per cause bit.
0x01C  LINK_STATUS   RO      0          [8:0] link up per port.
0x020  FAULT_STATUS  RO/W1C  0          [4:0] records in the log (0 to 16), [16] OVERFLOW
                                        (W1C).
0x024  FAULT_POP     WO      -          Any write removes the oldest record.
0x028  FAULT_TIME_LO RO      0          Oldest record's local time, ns [31:0].
0x02C  FAULT_TIME_HI RO      0          Oldest record's local time, ns [63:32].
0x030  FAULT_INFO    RO      0          Oldest record, [7:0] code, [11:8] port, [27:16] VL.
0x034  ECC_CORRECTED RO      0          Words read with a corrected error, wraps.
0x038  ECC_DOUBLE    RO      0          Words read with a double error, wraps.
0x03C  STATS_CLEAR   WO      -          Writing [0] = 1 clears every per-port counter and
                                        byte counter.
====== ============= ======= ========== ===================================================

The fault log holds 16 records. A record is stamped with the local time (ns)
of the cycle in which its unit reports it, and appears in FAULT_STATUS 3 to
18 core cycles later. Each of the fault sources (the ingress, the buffer, the
nine egress ports, the schedules, the synchronization unit, the host port and
nk_csr itself) has room for one record on its way to the log, and records of
different sources enter the log in round-robin order. A record is lost, and
OVERFLOW is set, when its source's place is still occupied or when the log
holds 16 records as it arrives. When the log is empty, FAULT_TIME_LO,
FAULT_TIME_HI and FAULT_INFO read as zero and FAULT_POP has no effect. Every
record added sets IRQ_CAUSE.FAULT, and every record lost sets
IRQ_CAUSE.FAULT_OVF, also while OVERFLOW is already set.

11.3 Quota registers
--------------------

The quota registers are listed in the table below. Quotas are cells, in bits
[14:0].

====== ============ ====== =========== ==============================================
Offset Name         Access Reset       Description
====== ============ ====== =========== ==============================================
0x100  QUOTA_TT     RW     NUM_CELLS/8 Cells for TT and sync frames.
0x104  QUOTA_RC     RW     NUM_CELLS/4 Cells for RC frames.
0x108  QUOTA_BE     RW     5/8 x       Cells for BE frames (the rest, 10,240 at
                           NUM_CELLS   full size).
0x10C  QUOTA_STATUS W1C    0           [0] a quota write was refused.
0x110  FREE_CELLS   RO     -           Cells on the free list, NUM_CELLS once idle
                                       after INIT_DONE.
0x114  USED_TT      RO     0           Cells held by TT and sync frames.
0x118  USED_RC      RO     0           Cells held by RC frames.
0x11C  USED_BE      RO     0           Cells held by BE frames.
====== ============ ====== =========== ==============================================

A quota write that would make the three quotas sum above NUM_CELLS, or that
sets any bit above bit 14, is refused. The register keeps its value, the
response is SLVERR, QUOTA_STATUS[0] is set and FAULT_QUOTA_CONFIG is logged
(port 0, VL 0).

11.4 Per-port registers
-----------------------

Each port p (0 to 8) has a block at 0x1000 + p x 0x100, listed in the table
below. The counters count only while EN_STATISTICS is set.

=========== ============== ====== ========== ===============================================
Offset      Name           Access Reset      Description
=========== ============== ====== ========== ===============================================
0x00        CTRL           RW     0x00000001 [0] ENABLE. A clear bit makes the port link down
                                             to the core.
0x04        PCP_MAP        RW     0x00FAC688 BE queue of PCP i in bits [3i+2:3i] (identity).
0x08        VLAN           RW     0x00000001 [11:0] PVID, [14:12] default PCP.
0x0C        BACKLOG_TT     RW     NUM_CELLS  Limit in cells for TT and sync, [14:0].
0x10        BACKLOG_RC     RW     NUM_CELLS  Limit in cells for RC, [14:0].
0x14        BACKLOG_BE     RW     NUM_CELLS  Limit in cells for BE, [14:0].
0x18        BE_STRICT      RW     0xFF       Bit q set makes BE queue q strict, otherwise
                                             weighted.
0x1C        CABLE_DELAY    RW     0          Ingress cable delay in ns, [15:0].
0x20 + 4q   BE_QUANTUM q   RW     2048       DWRR quantum of BE queue q in bytes, [15:0].
0x80 + 4c   Counter c      RO     0          Counter number c of nk_cnt_e (0 to 23), 32
                                             bits, wraps.
0xE0        RX_BYTES_LO    RO     0          Received bytes [31:0]. Reading latches
                                             RX_BYTES_HI.
0xE4        RX_BYTES_HI    RO     0          Latched received bytes [63:32], 0 before the
                                             first read of RX_BYTES_LO.
0xE8        TX_BYTES_LO    RO     0          Sent bytes [31:0]. Reading latches TX_BYTES_HI.
0xEC        TX_BYTES_HI    RO     0          Latched sent bytes [63:32], 0 before the first
                                             read of TX_BYTES_LO.
=========== ============== ====== ========== ===============================================

Offsets 0x40 to 0x7C and 0xF0 to 0xFC are unmapped, and so are
the blocks of ports 9 to 15 (0x1900 to 0x1FFF). STATS_CLEAR also clears the
latched high words. The counters of nk_cnt_e are listed below with their
numbers. Byte counts
include the FCS and exclude the preamble.

== =================== == ===================
c  Counter             c  Counter
== =================== == ===================
0  CNT_RX_FRAMES       12 CNT_DROP_LINK
1  CNT_RX_FCS_ERR      13 CNT_DROP_TT_STOP
2  CNT_RX_LEN_ERR      14 CNT_DROP_TT_LIMIT
3  CNT_RX_CODE_ERR     15 CNT_DROP_TT_LATE
4  CNT_RX_OVERFLOW     16 CNT_DROP_GUARD
5  CNT_DROP_VL         17 CNT_DROP_DRAIN
6  CNT_DROP_VLAN       18 CNT_TX_FRAMES
7  CNT_DROP_WINDOW     19 CNT_TX_ECC_ABORT
8  CNT_DROP_POLICE     20 CNT_DROP_HOST_RING
9  CNT_DROP_QUOTA      21 CNT_DROP_NOT_READY
10 CNT_DROP_NO_DEST    22 CNT_LOCAL_FAULT
11 CNT_DROP_BACKLOG    23 CNT_REMOTE_FAULT
== =================== == ===================

11.5 Lookup registers
---------------------

The lookup registers are listed in the table below.

====== =========== ====== ========== ===================================================
Offset Name        Access Reset      Description
====== =========== ====== ========== ===================================================
0x400  BE_CMD      WO     -          [1:0] op, 1 insert static, 2 delete. Starts the
                                     command on the staged key.
0x404  BE_MAC_LO   RW     0          MAC [31:0].
0x408  BE_MAC_HI   RW     0          [15:0] MAC [47:32], [27:16] VID.
0x40C  BE_PORT     RW     0          [3:0] port.
0x410  BE_STATUS   RO     0          [0] busy, [1] last command failed.
0x414  LEARN_FAIL  RO     0          Learning requests refused by a full set, wraps.
0x418  LEARN_CTRL  RW     0x00000001 [0] learning enable, [31:8] aging period in units
                                     of 2^16 core cycles (0 disables aging).
0x41C  LEARN_LOST  RO     0          Learning requests lost to a full queue, wraps.
====== =========== ====== ========== ===================================================

An insert writes the key with BE_PORT as a static entry. It overwrites the
way of a key already present, and otherwise takes the lowest free way. A set
whose four ways are valid refuses it. A delete removes the key, static or
dynamic. BE_STATUS[1] is set when an insert is refused or a delete finds no
key, and is cleared when the next command starts. A write to BE_CMD is
answered when its command enters the table pipeline, and busy stays set until
the command has finished. A write to BE_CMD while busy is set is held until
the previous command has finished. An op of 0 or 3 does nothing. Other
offsets of BLK_LOOKUP return SLVERR.

11.6 VL table
-------------

Each VL has eight words at TBL_VL + vl x 32 + 4w, laid out as the packed
nk_vl_entry_t (word w is bits [32w+31:32w]). The fields are listed in the
table below. Every entry is 0 (invalid) after the initial sweep.

==== ======= ============ ==================================================
Word Bits    Field        Description
==== ======= ============ ==================================================
0    [0]     valid        Entry in use.
0    [2:1]   class        0 invalid, 1 RC, 2 TT, 3 SYNC.
0    [6:3]   in_port      Expected ingress port.
0    [15:7]  mask         Egress ports, bit 8 the host port.
0    [18:16] rc_queue     RC queue at every egress port.
0    [22:19] tt_limit     TT queue limit in frames, 0 counts as 1.
0    [23]    win_enable   Check the TT acceptance window.
0    [26:24] sync_master  Master index of a SYNC VL.
0    [30:27] sync_types   Allowed types, [27] IN, [28] CS, [29] CA, [30] CP.
1    [31:0]  win_offset0  Window offset in ns, bank 0.
2    [31:0]  win_width0   Window width in ns, bank 0.
3    [31:0]  win_offset1  Window offset in ns, bank 1.
4    [31:0]  win_width1   Window width in ns, bank 1.
5    [31:0]  rc_gap       RC minimum gap in ns.
6    [31:0]  rc_jitter    RC jitter allowance in ns.
7    [31:0]  reserved     Its write commits the entry.
==== ======= ============ ==================================================

A multi-word entry is written atomically. Writes of words 0 to 6 go into one
staging register in the owning unit, and the write of word 7 writes the staged
words 0 to 6 and word 7 into the entry in one RAM write. The staging register
is shared by all entries and is not cleared by the commit. Software must
therefore write the eight words of one entry in order before it starts
another. A read returns the word of the entry in the table, not a staged word.
A lookup sees the whole old entry or the whole new one.

11.7 VLAN table
---------------

Each VID has one word at TBL_VLAN + vid x 4, with the member ports in bits
[8:0]. Every entry is 0x1FF (all ports) after the initial sweep.

11.8 BE table
-------------

The BE table is read-only through the window at TBL_BE + (set x 4 + way) x
16, with the words listed in the table below, and a write returns SLVERR. A
read passes through the table pipeline and sees every update before it.
Every way is empty after the initial sweep.

==== ======== ==============================================
Word Bits     Content
==== ======== ==============================================
0    [31:0]   MAC [31:0]
1    [15:0]   MAC [47:32]
1    [27:16]  VID
2    [3:0]    Port
2    [8]      Valid
2    [9]      Static
2    [11:10]  Age
3    -        Reserved, reads 0.
==== ======== ==============================================

11.9 Policing table
-------------------

Each VL has two read-only words at TBL_POLICE + vl x 8 holding N of section
4.5, in ns of the monotonic count. Word 0 is N[31:0] and word 1 is N[63:32].
A write returns SLVERR. Every entry is 0 after the initial sweep.

11.10 Per-VL statistics
-----------------------

Each VL has four read-only words at TBL_VL_STATS + vl x 16, listed in the
table below, and a write returns SLVERR. The counters are 32 bits and wrap.
They are cleared by the initial sweep after a core reset, and STATS_CLEAR does
not clear them.

==== ======================================================================
Word Content
==== ======================================================================
0    Frames of the VL forwarded by the ingress with a non-empty mask,
     counted at the verdict. A frame that ends with an error afterwards is
     still counted.
1    Frames dropped outside their acceptance window.
2    Frames dropped by policing.
3    Reserved, reads 0.
==== ======================================================================

11.11 Time registers
--------------------

The time registers are listed in the table below.

====== ============= ====== ========== ===============================================
Offset Name          Access Reset      Description
====== ============= ====== ========== ===============================================
0x200  TIME_NS_LO    RO     0          Local time ns [31:0]. Reading latches
                                       TIME_NS_HI and TIME_FRAC in the same cycle.
0x204  TIME_NS_HI    RO     0          Latched local time ns [63:32].
0x208  TIME_FRAC     RO     0          Latched fraction, 2^-32 ns.
0x20C  MONO_NS_LO    RO     0          Monotonic count ns [31:0]. Reading latches
                                       MONO_NS_HI.
0x210  MONO_NS_HI    RO     0          Latched monotonic count ns [63:32].
0x214  RATE          RW     0          Signed rate correction, 2^-32 ns per cycle,
                                       saturated at +/-0x369D03.
0x218  SLEW_LIMIT    RW     0x1AAAAA   [23:0] largest slew step, 2^-32 ns per cycle,
                                       saturated at 0x1AAAAA. The whole written word
                                       is compared with 0x1AAAAA.
0x21C  ADJUST        WO     -          Signed offset in ns. Replaces the remaining
                                       slew offset.
0x220  ADJUST_REMAIN RO     0          Remaining slew offset, signed ns.
0x224  STEP_LO       RW     0          Step in ns [31:0].
0x228  STEP_HI       RW     0          Step in ns [63:32], signed. The write requests
                                       the step.
0x22C  TIME_STATUS   RO     0          [0] STEP_PENDING, [1] SLEWING.
0x230  STEP_COUNT    RO     0          Steps applied, wraps.
====== ============= ====== ========== ===============================================

Other offsets of BLK_TIME return SLVERR. RATE and ADJUST are also written by
the synchronization unit. When the host
and the synchronization unit write one of them in the same cycle, the
synchronization unit's value is kept.

11.12 Sync registers
--------------------

The sync registers are listed in the table below.

====== =============== ====== ========== =============================================
Offset Name            Access Reset      Description
====== =============== ====== ========== =============================================
0x300  SYNC_CTRL       RW     0          [0] ENABLE, [1] CM (0 client), [2] RATE_EN
                                         (unused by the CM, section 9.3).
0x304  SYNC_STATUS     RO     0          [1:0] state (0 INTEGRATE, 1 COLDSTART,
                                         2 TENTATIVE, 3 SYNC), [2] SYNCED, [11:8]
                                         members of the last CP or midpoint, [23:16]
                                         its membership.
0x308  SYNC_PERIOD     RW     20000      Integration cycle in ns.
0x30C  SYNC_K          RW     0          [1:0] k, 0 to 2. A value of 3 is refused
                                         with SLVERR. Checked as in section 9.4.
0x310  SYNC_THRESH     RW     0x00000222 [3:0] INTEGRATE_THRESH, [7:4]
                                         COLDSTART_THRESH, [11:8] SYNC_THRESH.
                                         Checked as in section 9.4.
0x314  MAX_TX_DELAY    RW     0          Maximum transmission delay in ns.
0x318  ACC_WINDOW      RW     0          Acceptance window half-width in ns.
0x31C  COMP_DELAY      RW     0          Compression delay in ns.
0x320  SYNC_TIMERS     RW     0x02020302 In integration cycles, [7:0]
                                         LISTEN_TIMEOUT, [15:8] CS_WINDOW, [23:16]
                                         TENTATIVE_TIMEOUT, [31:24] CLIQUE_CYCLES.
                                         Checked as in section 9.4.
0x324  SYNC_PORTS      RW     0          [7:0] ports on which the CM sends its CP.
0x328  CP_VL           RW     0          [11:0] VL of the CM's CP.
0x32C  SRC_MAC_LO      RW     0          SA of generated frames [31:0].
0x330  SRC_MAC_HI      RW     0          SA of generated frames [47:32], [15:0].
0x334  INTEG_CYCLE     RO     0          [15:0] current integration cycle.
0x338  LAST_CORRECTION RO     0          Last offset correction, signed ns.
0x33C  SYNC_OUTSIDE    RO     0          Sync frames outside the acceptance window,
                                         wraps.
0x340  REINTEGRATIONS  RO     0          Returns to INTEGRATE, wraps.
0x344  SYNC_BIAS       RO     0          Bias estimate B of the CM (section 9.3),
                                         signed, 2^-16 ns, saturated to 32 bits.
                                         0 on a client.
====== =============== ====== ========== =============================================

A SYNC_PERIOD write below 1,000 is refused with SLVERR and leaves the
register unchanged, and so are the writes that break a rule of section 9.4
or set k to 3. Other offsets of BLK_SYNC return SLVERR.

11.13 Schedule registers and table
----------------------------------

Each network port p (0 to 7) has a block at 0x800 + p x 0x80, listed in the
table below.

====== ============== ====== ========= ==============================================
Offset Name           Access Reset     Description
====== ============== ====== ========= ==============================================
0x00   SCHED_CTRL     RW     0         [0] ENABLE. Clearing it stops the schedule.
0x04   SCHED_SWAP     WO     -         Writing [0] = 1 requests a swap.
0x08   SCHED_STATUS   RO     0         [0] active bank, [1] swap pending, [2]
                                       running, [3] TT dispatch active.
0x0C   START_LO       RW     0         Start time ns [31:0].
0x10   START_HI       RW     0         Start time ns [63:32].
0x14   CYCLE_LEN0     RW     10000     Cycle length of bank 0 in ns.
0x18   CYCLE_LEN1     RW     10000     Cycle length of bank 1 in ns.
0x1C   ENTRIES0       RW     0         [12:0] entries in use in bank 0.
0x20   ENTRIES1       RW     0         [12:0] entries in use in bank 1.
0x24   CYCLE_COUNT    RO     0         Cycles since start, wraps.
0x28   CYCLE_START_LO RO     0         Current cycle start ns [31:0]. Reading
                                       latches CYCLE_START_HI.
0x2C   CYCLE_START_HI RO     0         Latched current cycle start ns [63:32].
0x30   ORDER_ERRORS   RO     0         Entries skipped for order, wraps.
====== ============== ====== ========= ==============================================

A cycle length outside 10,000 to 1,000,000,000 ns, or an entry count above
SCHED_DEPTH, is refused with SLVERR. Writes of START while the schedule runs,
and of the active bank's CYCLE_LEN and ENTRIES, are refused with SLVERR.
The active bank is the one in use while the schedule runs, so both banks
can be written while it is stopped. The inactive bank's CYCLE_LEN and
ENTRIES are refused while a swap is pending. The whole written word of
ENTRIES is compared with SCHED_DEPTH. Offsets 0x34 to 0x7C
of a port block, and 0xC00 to 0xFFF of BLK_SCHED, are unmapped.

Schedule entries are at TBL_SCHED + ((p x 2 + bank) x 4096 + entry) x 16,
with the words listed in the table below. Words 0 to 2 are staged and the
write of word 3 writes the entry whole.

==== ======= ========= ======================================================
Word Bits    Field     Description
==== ======= ========= ======================================================
0    [31:0]  offset    Window start in ns from the cycle start.
1    [31:0]  length    Window length in ns.
2    [11:0]  vl        VL of a TT window.
2    [16]    sync      Sync window, usable by any sync frame.
3    [31:0]  reserved  Its write commits the entry.
==== ======= ========= ======================================================

The staging registers are shared by every port and bank, as for the VL
table. While the schedule runs, a write of any word of an entry in the
active bank, or in the inactive bank while a swap is pending, is refused
with SLVERR and changes nothing. A read returns the word of the entry in the table, and word 3
reads as zero. Entries at or above SCHED_DEPTH are unmapped.

11.14 Host port registers
-------------------------

The host port registers are listed in the table below.

====== ============== ====== ===== ==================================================
Offset Name           Access Reset Description
====== ============== ====== ===== ==================================================
0x500  HOST_CTRL      RW     0     [0] ENABLE.
0x504  HOST_IRQ_CAUSE RW1C   0     [2:0] TX ring c completed a frame, [6:4] RX
                                   ring c wrote a frame, [8] AXI error, [9]
                                   LEN_ERROR, a TX descriptor length refused.
0x508  HOST_IRQ_MASK  RW     0     Enable per HOST_IRQ_CAUSE bit.
0x50C  HOST_STATUS    RO     0     [2:0] TX ring c stopped, [6:4] RX ring c
                                   stopped.
====== ============== ====== ===== ==================================================

Ring r has a block at 0x540 + r x 0x20. Rings 0 to 2 are the TX rings of TT,
RC and BE, and rings 3 to 5 the RX rings in the same order. The ring
registers are listed in the table below.

====== ========= ====== ===== ======================================================
Offset Name      Access Reset Description
====== ========= ====== ===== ======================================================
0x00   BASE_LO   RW     0     Ring base [31:0], 32-byte aligned, [4:0] read 0.
0x04   BASE_HI   RW     0     Ring base [47:32], [15:0].
0x08   SIZE      RW     0     Descriptors in the ring, a power of two from 2 to
                              4,096. 0 leaves the ring inactive.
0x0C   PROD      RW     0     Producer index, written by the host.
0x10   CONS      RO     0     Consumer index, advanced by the host port.
0x14   RING_CTRL RW     0     [0] ENABLE, [1] STOPPED (W1C, restarts the ring).
====== ========= ====== ===== ======================================================

The writes listed below are refused with SLVERR and leave the register as it
was.

* A SIZE value that is not a power of two from 2 to 4,096.
* A SIZE, BASE_LO or BASE_HI write while the ring's ENABLE bit is set.
* A PROD value not below SIZE.

An accepted SIZE write sets PROD and CONS to 0. Other offsets of BLK_HOST
return SLVERR, and so do the offsets 0x18 and 0x1C of every ring block.

The ring is empty when PROD equals CONS and full when PROD + 1 equals CONS
modulo SIZE. A descriptor is 32 bytes, with the words listed in the table
below.

==== ======= ===================================================================
Word Bits    Content
==== ======= ===================================================================
0    [31:0]  Buffer address [31:0].
1    [15:0]  Buffer address [47:32].
2    [13:0]  TX: frame length without FCS. RX: buffer size when posted, frame
             length without FCS when written back.
3    [0]     RX: DONE, set on write-back.
3    [11:8]  RX: ingress port.
3    [27:16] RX: VL of a critical frame.
4-6  -       RX: SFD timestamp, 80 bits in 2^-16 ns, word 4 the lowest.
7    -       Reserved, 0.
==== ======= ===================================================================

A received frame longer than the posted buffer is dropped and counted
CNT_DROP_HOST_RING, and the descriptor is kept for the next frame. A
transmit descriptor is not written back.

11.15 Interrupt causes
----------------------

The bits of IRQ_CAUSE and IRQ_MASK are listed in the table below. Each bit
is set as shown and cleared by writing 1.

=== ============== ==================================================
Bit Name           Set by
=== ============== ==================================================
0   FAULT          A record added to the fault log.
1   FAULT_OVF      A fault record lost.
2   LINK           A change of any LINK_STATUS bit.
3   ECC_DOUBLE     A double error.
4   SYNC           A change of the synchronization state.
5   HOST           A bit of HOST_IRQ_CAUSE enabled in HOST_IRQ_MASK, in
                   every cycle in which it is set, so HOST_IRQ_CAUSE is
                   cleared first.
6   SCHED          A schedule swap taking effect.
=== ============== ==================================================

12 Resets and initialization
============================

12.1 Core reset
---------------

A core reset loses the buffer contents, every queue, every register (which
returns to its reset value), the time base and monotonic count (both 0), the
synchronization state (INTEGRATE), and the schedule state (stopped). All
crossing FIFOs of every port empty as a whole, and their port sides are
cleared within one core cycle of the start of the reset whether or not the
port clocks run. During the core reset the AXI4-Lite ready signals are low,
the AXI4 master issues nothing, the receive MACs drop incoming frames without
counting them and the transmit MACs send idle. A frame being sent when the
reset starts is cut short on the wire.

The core reset reaches every unit through a stage of that unit's own, a flop
that i_core_rst_n clears as soon as it falls and that releases the unit at
the first rising core clock edge at which i_core_rst_n is high. That edge is
the end of the reset in what follows. i_core_rst_n must stay low across at
least two rising core clock edges, and its rise is sampled by the core clock
like any other core input. The AXI4-Lite AWREADY, WREADY, BVALID, ARREADY and
RVALID, the AXI4 AWVALID, WVALID and ARVALID, and o_irq are also held low by
a stage of their own while i_core_rst_n is low and up to the end of the
reset. They fall without waiting for a clock edge. The AXI4-Lite slave
accepts a transfer from the second rising core clock edge at which
i_core_rst_n is high, and local time and the monotonic count advance from the
same edge. The AXI4 master issues nothing until HOST_CTRL.ENABLE and a ring
are enabled. Read data and write responses to transfers issued before the
reset are accepted and ignored. Accesses to a table whose initial sweep is
still running are held until its sweep ends. The VL, VLAN, BE, policing,
per-VL statistics and queue tables are swept, and the free list is built,
before STATUS.INIT_DONE is set. INIT_DONE is set within max(2 x NUM_CELLS,
4,096) + 1,024 core cycles of the end of the reset, because the VLAN table
always holds 4,096 entries. Frames that reach the ingress before INIT_DONE are
dropped (E25). The schedule table is not swept, because ENTRIES0 and ENTRIES1
reset to 0.

12.2 Port receive reset
-----------------------

A reset of one port's receive domain alone makes the port link down to the
core, and its egress drains as in section 6.6. The core takes the reset
through a two-flop synchronizer and a hold flop, so from the fourth core edge
after the reset is asserted (the fifth when a synchronizer flop resolves late)
no word is read from the receive crossing and the port is link down to the
core. Words read before then are delivered as usual. The crossing FIFO then
empties as a whole. The receive side of the port takes no word into the
crossing from the start of the reset until the core has emptied it. Frames
that already reached the core are not affected.

A frame has started for the reset when the rising receive clock edge that
samples the column after its start column (XGMII) or its SFD byte (GMII) came
before the reset was asserted. A started frame whose last word the core had
not read when it stopped reading the crossing is cut, and it is counted
CNT_RX_CODE_ERR once, whether the reset met it before any of its words entered
the crossing, between words or after its last word. A frame that had not
started is ignored and counted nowhere.

After the reset ends, the port is link up again once the reset has passed the
synchronizers (a few port and core cycles, as in section 3.2). Reception does
not wait for that. A frame whose start column (XGMII) or first preamble byte
(GMII) is sampled in the first receive clock cycle after the reset ends, or
later, is received. A frame whose start fell inside the reset is ignored and
counted nowhere. A link fault that began before the reset is counted once
(section 3.6).

12.3 Port transmit reset
------------------------

A reset of one port's transmit domain alone makes the port link down to the
core from the fourth core edge after it is asserted (the fifth when a
synchronizer flop resolves late), through a two-flop synchronizer and a hold
flop of the core clock. Both transmit crossings take words until that edge,
and the words are lost with the frame they belong to. Its egress then aborts
the frame in flight, flushes both transmit FIFOs and drains every queue
(section 6.6). The pins send idle during the reset, which cuts short a frame
on the wire. The receive side of the port keeps receiving. After the reset
ends, the port is link up again once the reset has passed the synchronizers,
and frames committed from then on are sent. Frames committed before it are
drained, even when the reset lasts one port clock cycle. A frame whose last
column left the pins whole before the reset is counted CNT_TX_FRAMES
(section 6.8).

13 Concurrent requests
======================

Where two requests meet on one address or resource, the outcome is as given
in the table below. Every read-modify-write table (reference counts, free
list, queue tables, BE table, policing state, per-VL statistics) is one
serialized pipeline that forwards pending writes, and host accesses and sweeps
enter the same pipeline.

================================ =========================================================
Requests                         Outcome
================================ =========================================================
Host write of a VL, VLAN or      A lookup sees the whole old or the whole new entry. A
schedule entry and a lookup      lookup requested after the write response sees the new
of it                            entry.
Two updates of one table entry   Applied one after the other, each on the result of the
in adjacent cycles               other. No update is lost.
Host BE insert and a learning    Applied in either order. The result is the static entry
request of the same key          with the host's port in both orders.
Host BE delete and a learning    Order free. The key is absent, or present as learned.
request of the same key
Host BE insert and a learning    Order free. Either the insert takes the way and the
request of another key, into a   request counts in LEARN_FAIL, or the request takes it and
set with one free way            the insert fails (BE_STATUS[1]).
Host BE delete and an aging      The key is absent. BE_STATUS[1] is set when the sweep
sweep that removes the key       removed it first.
Host BE insert and an aging      The key is present as a static entry with the host's port,
sweep that removes the key       in its old way or in the lowest free way of its set.
Host BE command and a lookup of  The lookup sees the set before or after the command,
the same key                     never a partial entry. A frame whose SFD is received after
                                 a read of BE_STATUS that returns busy clear is looked up
                                 in the set as the command left it.
Learning request of one port     The lookup sees the entry before or after the request.
and a lookup of the same key
from another port
LEARN_CTRL write that clears     A request made before the write response is applied or
learning and a learning request  dropped. The request of a frame that ends after the write
                                 response is dropped.
Aging sweep and a learning       Applied in either order. A learned entry has age 0 or 1
request of the same set          afterwards.
Enqueue and dequeue of one       Exact in any cycle offset. A frame enqueued to an empty
queue                            queue can be dequeued from the next cycle, and the count
                                 stays exact.
Two releases of one frame in     Each decrements the count once. The frame is freed once,
adjacent cycles                  by the last release.
Commit and link down of a port   The port either prunes the frame (CNT_DROP_LINK) or
in the same cycle                enqueues and drains it (CNT_DROP_DRAIN). It counts one of
                                 them and releases the frame once.
Quota write and a cell           The allocation is checked against the old or the new
allocation                       quota.
W1C write and a hardware set of  The bit stays set.
the same bit
STATS_CLEAR or a counter read    Order free. The event is counted before or after.
and a counter event
Two events of one counter of a   Both are counted. This holds for the host port and
port in one cycle                the port 8 egress on CNT_DROP_HOST_RING and
                                 CNT_DROP_DRAIN, and for the MAC and the egress on
                                 CNT_DROP_DRAIN.
Host write of RATE or ADJUST     The synchronization unit's value is kept.
and a sync update
Step request and a staged timed  The step waits until no timed frame is staged.
frame
Swap request and a cycle         The swap rule of section 10.3 decides the boundary.
boundary
Two faults in one cycle from     Both are logged while the log has room and each source's
different sources                place is free, in either order and with the same time.
FAULT_POP and a new record       Both take effect. If the log is full, the pop does not
reaching the log in one cycle    make room and the record is lost.
AXI4-Lite read and write         Order free (section 3.3).
outstanding together
PROD write and a descriptor      The fetch uses the old or the new PROD.
fetch of the same ring
W1C of RING_CTRL.STOPPED and an  The ring stays stopped.
AXI error of the same ring
Register time-out and a late     The answer is discarded, and the next access to
answer of the unit               that unit waits for it (section 3.3). An answer in
                                 the last cycle completes the access.
================================ =========================================================

14 References
=============

[DRR] M. Shreedhar and G. Varghese, "Efficient Fair Queuing Using Deficit
Round Robin", Proceedings of ACM SIGCOMM, 1995.
