Morwong-PHY interface specification
===================================

Morwong-PHY trains and tracks the timing trims of a two-channel LPDDR4X PHY.
It talks to software over APB4, to the memory controller over DFI, to the
DRAM through an abstract command-request port and its response port, and to
the PHY's delay lines and Vref DACs through a registered trim bus. Everything
runs on one clock (``clk``), and the only reset is ``rst_n``.

This document is what a verifier needs to model the block from its ports. The
unit boundaries and internal buses are in *Morwong-PHY units and internal
interfaces*, and each unit has its own design note.

Parameters
----------

========================= =============== ======== ==================================
Parameter                 Range           Default  Meaning
========================= =============== ======== ==================================
``NUM_CH``                1 to 4          2        DRAM channels
``LANES_PER_CH``          1 to 4          2        byte lanes per channel (8 DQ, 1 DQS)
``TAPS_PER_UI``           32 to 256       64       delay taps per unit interval
``NUM_FSP``               2 to 8          4        frequency set points
========================= =============== ======== ==================================

In the text below ``L`` is ``LANES_PER_CH``, ``T`` is ``TAPS_PER_UI`` and
``BEAT_W`` is ``64 * L`` (8 transfers of every DQ of one channel).

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

================ === ===== ==============================================
Port             Dir Width Description
================ === ===== ==============================================
``clk``          in  1     DFI clock, also the APB clock
``rst_n``        in  1     asynchronous reset, active low
``fault``        out 1     latched safe-state fault
``irq``          out 1     level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero
================ === ===== ==============================================

APB4
~~~~

Standard APB4 completer signals ``apb_psel``, ``apb_penable``,
``apb_pwrite``, ``apb_paddr[15:0]``, ``apb_pwdata[31:0]``,
``apb_pstrb[3:0]``, ``apb_pprot[2:0]`` (ignored), ``apb_prdata[31:0]``,
``apb_pready`` and ``apb_pslverr``.

DFI
~~~

=========================== === ========== ==========================================
Port                        Dir Width      Description
=========================== === ========== ==========================================
``dfi_init_start``          in  1          init or frequency-change request
``dfi_frequency``           in  5          target set point, sampled when start rises
``dfi_init_complete``       out 1          handshake complete
``dfi_phyupd_req``          out NUM_CH     PHY update request per channel
``dfi_phyupd_type``         out NUM_CH x 2 always 0
``dfi_phyupd_ack``          in  NUM_CH     controller grants the PHY update
``dfi_ctrlupd_req``         in  NUM_CH     controller offers an update window
``dfi_ctrlupd_ack``         out NUM_CH     PHY takes the controller's window
=========================== === ========== ==========================================

Command-request port
~~~~~~~~~~~~~~~~~~~~

A command is transferred in a cycle where ``cmd_req_valid`` and
``cmd_req_ready`` are both high. Once ``cmd_req_valid`` is high, it and every
payload field stay unchanged until the transfer. ``cmd_req_ready`` may depend
on nothing of the block and may stay low for any time. Every output of the
port depends only on the block's flops, except that the first offer of a
drift-tracking command also depends on ``dfi_phyupd_ack`` and ``dfi_ctrlupd_req`` of the
same cycle (see Drift tracking, Measurement), so ``cmd_req_valid`` has a
combinational path from those inputs.

======================= === ====== ================================================
Port                    Dir Width  Description
======================= === ====== ================================================
``cmd_req_valid``       out 1      a beat is offered
``cmd_req_ready``       in  1      the beat is taken
``cmd_req_ch``          out 2      channel
``cmd_req_op``          out 4      operation, table below
``cmd_req_mr_addr``     out 8      mode-register address (MRW, MRR)
``cmd_req_mr_opcode``   out 8      mode-register opcode (MRW)
``cmd_req_last``        out 1      last beat of this command
``cmd_req_data``        out BEAT_W write data beat (FIFO write), zero otherwise
======================= === ====== ================================================

=========== ===== ============================== ===== ===============
Operation   Code  Meaning                        Beats Response beats
=========== ===== ============================== ===== ===============
MRW         0     mode-register write            1     0
MRR         1     mode-register read              1     1
FIFO_WR     2     MPC write FIFO                 2     0
FIFO_RD     3     MPC read FIFO                  1     2
RDQ_CAL     4     MPC read DQ calibration        1     2
OSC_START   5     MPC start DQS oscillator       1     0
CBT_PAT     6     command-bus training pattern   1     1
WL_PULSE    7     write-leveling DQS pulse       1     1
GATE_PROBE  8     read DQ calibration burst used 1     2
                  to probe the read gate
=========== ===== ============================== ===== ===============

Codes 9 to 15 are never issued.

Command-response port
~~~~~~~~~~~~~~~~~~~~~

Responses have no ready. They return in command order, each as the number of
beats given above, on consecutive or non-consecutive cycles, with
``cmd_rsp_last`` on the final beat. The block never has more commands
outstanding than it can receive.

=================== === ====== ==========================================
Port                Dir Width  Description
=================== === ====== ==========================================
``cmd_rsp_valid``   in  1      a response beat
``cmd_rsp_ch``      in  2      channel of the command it answers
``cmd_rsp_last``    in  1      last beat of the response
``cmd_rsp_data``    in  BEAT_W beat data
=================== === ====== ==========================================

Owed responses
~~~~~~~~~~~~~~

The block counts, per channel, the responses it is owed: one for every
command with response beats that was taken, minus one for every beat with
``cmd_rsp_last``. When a training or restore job is stopped by a step
limit, or the engines are stopped by safe-state entry, every response owed
at that moment becomes stale, a response whose first beat has already
arrived included. A command with response beats that is taken while the
fault is latched is owed a stale response, because no engine waits for it.
So is a command with response beats that a stop leaves on offer, whenever it
is taken. The block keeps this until the command is taken, through a fault
clear, a drain and the start of the next job, because the engine that issued
the command has been reset. A command without response beats (MRW, FIFO_WR,
OSC_START) is owed nothing in either case, so it starts no drain and no
give-up. Stale responses are consumed and discarded, so no engine sees them.

Below, ``SL`` is the ``STEP_LIMIT`` of the active set point, with 0 acting
as 1. The port must keep this latency bound: while a channel has a command
that is not fully answered, its next response beat arrives at most ``SL``
cycles after the later of the cycle in which its last command was taken and
the cycle of its last beat. A channel that has had no beat and no command
taken for ``SL`` cycles therefore owes nothing. A beat that comes later
breaks the bound.

A response is judged by its first beat, and its later beats follow that
judgement, unless its channel enters the drain (below) in the meantime:

=============================================== ============================================
Channel state at the beat                       Beat
=============================================== ============================================
draining                                        consumed, sets ``IRQ_STATUS.RSP_ERR``
stale response left                             consumed
owed a response                                 passed to the engines
owed nothing, or ``cmd_rsp_ch`` at or above     dropped, sets ``IRQ_STATUS.RSP_ERR``
``NUM_CH``
=============================================== ============================================

The rows are tried in order, and each row below the first applies to the
first beat of a response.

While a channel has a stale response or drains, no command of that channel
is offered, and such a command waits inside the block. A command that was
already on offer when its channel turned stale or began to drain stays on
offer until it is taken, as the valid and ready rule requires. The time a
command waits inside the block does not count towards the ``STEP_LIMIT``
of a recovery command. An engine command waits in the same way, and its
wait counts towards the ``STEP_LIMIT`` of its step.

Give-up. Let ``t`` be the last cycle in which a response turned stale. If
stale responses are left in cycle ``g = t + SL``, they are given up:
every stale count is cleared, and ``TRAIN_STATUS.timeout`` is set with the
lowest channel that still had one. The give-up sets no ``IRQ_STATUS`` bit
and leaves the step bits and set point of ``TRAIN_STATUS`` as they are.
When a job end writes ``TRAIN_STATUS`` in the same cycle, the timeout bit is
set and the channel is the give-up's. A stale response must therefore begin
by cycle ``g - 1``.

Drain. Every channel that had a stale response in cycle ``g`` drains from
cycle ``g`` on. Its owed count and any response in progress are forgotten,
and a command of the channel taken while it drains is not counted. Let
``e`` be the last cycle, from ``g`` on, in which a draining channel had a
beat or had a command taken, or ``g`` itself if there was none. Every
draining channel drains through cycle ``e + SL`` and leaves the drain at its
end, so draining channels leave together. From cycle ``e + SL + 1`` its
commands are offered again and its beats are judged by the counts, which
are 0 until a command of the channel is taken. ``SL`` is the value in cycle
``e``. A give-up or a fault clear during a drain adds its channels and
counts as such a cycle. Leaving the drain sets no status bit.

A drain is bounded. Counted from the last cycle in which a channel entered
the drain, only the first ``20 * NUM_CH`` cycles with a beat or a taken
command of a draining channel count as ``e``. A later beat is still consumed
with ``RSP_ERR`` but does not extend the drain. A port that keeps the
latency bound has at most 19 such cycles per channel (eight two-beat
responses, the command left on offer and its two beats), so the limit
changes nothing for it. A drain therefore ends at most
``(20 * NUM_CH + 1) * SL`` cycles after the last entry, even with
``cmd_rsp_valid`` stuck high.

For example, with no further traffic, a late beat in cycle ``g + SL - 1`` or
``g + SL`` is consumed with ``RSP_ERR`` and keeps the channel draining
through ``g + 2SL - 1`` or ``g + 2SL``, and a late beat in cycle ``g + SL + 1``
finds the drain over and the channel owed nothing, so it is dropped with
``RSP_ERR``. Commands of the channel are offered again from cycle
``e + SL + 1``.

The recovery commands that follow every stop wait for the drain like any
command (see DFI handshake), so the handshake of a stop that leads to a
give-up completes only after every channel has left the drain. The bound
above limits this wait, which does not count towards the ``STEP_LIMIT`` of a
recovery command. The next job therefore finds no channel draining, unless a
recovery command was left on offer by its own time-out.

A beat that breaks the latency bound is never taken silently. During a
drain it is consumed with ``RSP_ERR``. Once the channel has left the drain
and owes nothing, it is dropped with ``RSP_ERR``. When a later command of
its channel is owed, the block cannot tell it from that command's response
and passes it on, the channel's responses are then one ahead of its
commands, and ``RSP_ERR`` is set when the surplus response arrives with
nothing owed or during a drain.

A FIFO_WR is never left unfinished on the port. If the engines are stopped
after its first beat was taken, the block offers the second beat, with zero
data and ``cmd_req_last`` set, before any other command. A second beat that
was already on offer stays on offer instead. Like any command, it waits
while its channel has a stale response or drains.

The owed and stale counts, the drain, the judgement of each response and
the state of an open FIFO_WR are kept twice, once for each lockstep engine
and each on that engine's own copy of the response stream. A difference
between the two is a lockstep mismatch (see Safe state).

Beat layout. Bit ``dq * 8 + t`` of a beat is transfer ``t`` (0 to 7) of DQ
``dq`` of the channel, where ``dq = lane * 8 + bit``. In a two-beat burst,
beat 0 holds transfers 0 to 7 and beat 1 transfers 8 to 15. An MRR returns
its 8-bit value in bits 7:0 of its beat.

Gate samples
~~~~~~~~~~~~

``phy_gate_early`` and ``phy_gate_late`` (in, ``NUM_CH x L``) are one-cycle
pulses from the PHY's gate monitor during normal read traffic. They are used
by read-gate tracking.

Trim bus
~~~~~~~~

Every trim-bus output comes straight from a flop and holds the decoded value
of its active-bank word. All delay outputs are in split form (below).

==================== ===================== ============================
Port                 Width                 Word
==================== ===================== ============================
``trim_ca_dly``      NUM_CH x 16           CA delay
``trim_wl_dqs``      NUM_CH x L x 16       write-leveling DQS delay
``trim_gate``        NUM_CH x L x 16       read gate delay
``trim_rd_vref``     NUM_CH x L x 7        receiver Vref code
``trim_rd_dq``       NUM_CH x L x 8 x 16   read DQ delay per bit
``trim_wr_dq``       NUM_CH x L x 8 x 16   write DQ delay per bit
==================== ===================== ============================

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. There is one clock domain, so this reset is the
reset of the whole block. While the block is in reset:

* ``apb_pready`` is low, so no APB transfer completes;
* ``dfi_init_complete``, ``dfi_phyupd_req`` and ``dfi_ctrlupd_ack`` are low;
* ``cmd_req_valid`` is low and response beats are ignored;
* ``fault`` and ``irq`` are low, and the trim bus shows every kind's reset
  value (table in Trim words).

After reset the block runs the init sweep, which writes every shadow word of
every channel and set point with the encoded reset value of its kind (zero
for an undefined slot). It takes ``NUM_FSP * 32 * L`` cycles, after which
``STATUS.INIT_DONE`` reads 1. An APB access to the shadow window during the
sweep waits, and a rising ``dfi_init_start`` during the sweep is acted on when
the sweep ends. An APB access or ``dfi_init_start`` may arrive in the first
cycle after reset ends.

Trim words
----------

A trim word holds 16 data bits and is stored with 6 check bits. A delay word
is ``{ui[7:0], tap[7:0]}`` with ``tap < T``; its linear position is
``ui * T + tap``. Vref words use bits 6:0. Offset words are signed 16-bit
two's-complement tap counts. The oscillator baseline word is
``{valid, count[14:0]}``.

SECDED code
~~~~~~~~~~~

A codeword ``c[21:0]`` is an extended Hamming code. Bits ``c[1]`` to
``c[21]`` are Hamming positions 1 to 21. Check bits sit at positions 1, 2, 4,
8 and 16, and data bits ``d[0]`` to ``d[15]`` sit, in ascending order, at
positions 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, 18, 19, 20 and 21. The
check bit at position ``2^k`` is the XOR of every other position whose index
has bit ``k`` set. ``c[0]`` is the XOR of ``c[21:1]``, so a codeword has even
overall parity.

Decoding forms the syndrome ``s`` (XOR of the indices of every set bit among
positions 1 to 21) and the overall parity ``p`` (XOR of all 22 bits).

============================ ===================================================
Syndrome and parity          Outcome
============================ ===================================================
``s = 0, p = 0``             clean
``p = 1, s = 0``             single error in ``c[0]``, corrected
``p = 1, 1 <= s <= 21``      single error at position ``s``, corrected
``p = 1, s > 21``            uncorrectable
``p = 0, s != 0``            uncorrectable (double error)
============================ ===================================================

Slot map
~~~~~~~~

Each channel has ``32 * L`` slots per set point. Lane ``l`` owns slots
``32 * l`` to ``32 * l + 31``.

=============== ============ ======================================
Offset in lane  Kind         Note
=============== ============ ======================================
0 to 7          RD_DQ        read DQ delay of bit 0 to 7
8 to 15         WR_DQ        write DQ delay of bit 0 to 7
16              WL_DQS       write-leveling DQS delay
17              GATE         read gate delay
18              RD_VREF      receiver Vref code
19              WR_OFS       write DQ drift offset
20              GATE_OFS     gate drift offset
21              CA_DLY       lane 0 only
22              CA_VREF      lane 0 only, sent by MRW
23              WR_VREF      lane 0 only, sent by MRW
24              OSC_BASE     lane 0 only
other           undefined
=============== ============ ======================================

A channel has ``21 * L + 4`` defined words, 46 in the default build.

Kinds and reset values
~~~~~~~~~~~~~~~~~~~~~~

The kind number indexes the default table.

==== ============ ============ =====================================
Kind Name         Reset value  Meaning
==== ============ ============ =====================================
0    CA_DLY       0x0100       1 UI
1    CA_VREF      0x0028
2    WR_VREF      0x0028
3    OSC_BASE     0x0000       baseline not valid
4    WL_DQS       0x0100       1 UI
5    GATE         0x0400       4 UI
6    RD_VREF      0x0040
7    RD_DQ        0x0010       16 taps
8    WR_DQ        0x0010       16 taps
9    WR_OFS       0x0000
10   GATE_OFS     0x0000
==== ============ ============ =====================================

Stores
~~~~~~

* The shadow copy holds every slot of every channel and set point, one RAM
  bank per channel. Software reads and writes it through the shadow window.
  A shadow write takes effect at the next load of that set point.
* The active bank holds the defined words of the active set point. The trim
  bus and the engines see it, and software reads it through the active
  window. Every training write or delta that changes an active word is
  mirrored to the word's shadow slot of the active set point a few cycles
  later, unless a load of that word comes first, and every pending mirror
  write is drained before a bulk load or a set-point change. A single-bit error in an active word is corrected in place in the
  cycle it is seen, and never changes the trim bus.
* An active word is poisoned from the first cycle its decode is
  uncorrectable until a load writes it (the safe-state default load, or the
  default or bulk load of a handshake). A poisoned word keeps its codeword:
  no training write, delta or correction writes it, even if a later upset
  makes it decode as correctable. Its trim-bus output holds the value it had
  before the word was first uncorrectable. A delta is dropped, and no word
  of its lane moves, when any word it would write is poisoned.
* The default table holds one word per kind and set point. Software may
  write it until ``CTRL.LOCK`` is set. If a default word is uncorrectable
  when it is loaded, the kind's reset value is loaded instead and the block
  enters the safe state.
* The MR table holds 32 entries ``{addr[7:0], opcode[7:0]}``.

Any uncorrectable word that is read, in any store, enters the safe state.

Single-bit errors are corrected and counted in ``SBE_COUNT``. Each field adds,
for every cycle, the number of words of its store corrected in that cycle, and
saturates at 255. A word is corrected when a decoder reads it with a
single-bit error:

* active bank: every active word that is not poisoned, in every cycle;
* shadow banks: every word read by a bulk load, an APB read or the scrubber,
  one per bank;
* default table: the row of the active set point in every cycle, and an APB
  read or a scrub step outside that row;
* MR table: an engine read, an APB read and a scrub step, one entry counted
  once when two of them read it in the same cycle.

A correction reaches ``SBE_COUNT`` and ``IRQ_STATUS.SBE`` within four cycles.

Scrubbing
~~~~~~~~~

While ``SCRUB_CFG.INTERVAL`` (N) is not zero, the scrubber walks every shadow
word, undefined slots included, at one word of every bank per step. Steps
start ``max(N, 3)`` cycles apart. The first step falls due ``max(N, 3)``
cycles after reset ends, and the interval keeps counting while N is 0, so a
step can start as soon as N is written. A step that falls due while the init
sweep runs or a higher client holds a bank (see Ordering) waits for them, and
the next interval counts from the step's start.

The walk goes from set point 0, slot 0, to set point ``NUM_FSP - 1``, slot
``32 * L - 1``, and then wraps. A step reads the same address in every bank,
and in the next cycle writes the corrected codeword back to every bank whose
word had a single-bit error. Read and write-back are one atomic pair (see
Ordering). An uncorrectable word is reported to the safe state like any
failing shadow read, and repaired as in Safe state. Writing N = 0 stops the
walk after the step in progress, and the position is kept for the next
start.

The MR table and the default table are scrubbed by a walk of their own, on
the same interval and with the same timing rules, one entry per step. It
covers MR entries 0 to 31 and then the default words of set point 0 to
``NUM_FSP - 1``, kind 0 to 10. A step that falls in a cycle with an APB
access to either table (its first access-phase cycle) or an engine MR read
waits until a cycle without one, and the next interval counts from the
step's start.

A table scrub step is a pipeline of three cycles. With the step in cycle g:

===== ===================================================================
Cycle Action
===== ===================================================================
g     the entry's codeword is read, and the walk advances
g + 1 the codeword is decoded
g + 2 write-back of the corrected codeword (single-bit error), or of the
      encoded reset value of the kind (uncorrectable default word), at the
      end of the cycle; an uncorrectable word is reported to the safe state
g + 4 ``SBE_COUNT`` and ``IRQ_STATUS.SBE`` hold the correction from this cycle
===== ===================================================================

The read and the write-back are one atomic pair. The write-back is dropped,
and the step counts nothing in ``SBE_COUNT``, when the same word is written
by anything else at the end of cycle g, g + 1 or g + 2. The word then keeps
that other write. The writes that drop it are:

* an APB write of the entry whose first access-phase cycle is g + 1 or
  g + 2;
* the write-back of an APB read of the entry (see Tables and windows),
  which lands in g when the read's first access-phase cycle is g - 1 and in
  g + 2 when it is g + 1;
* an engine MR read of the entry in g + 1 or g + 2 that finds a single-bit
  error (corrected and counted by the engine read);
* for a default word of the active set point in cycle g, g + 1 or g + 2, the
  correction of the active row in that cycle, and its repair while the fault
  is latched (see Safe state).

An APB write whose first access-phase cycle is g + 3 or later comes after the
write-back, so the step counts its correction and the APB value is read back.
An APB read whose first access-phase cycle is g + 2 reads the word before the
step's write-back, so the read's own write-back is dropped and the step counts
the correction.
A word of the active row is corrected by the active row in the cycle of the
read, so the step that reads it never writes it back or counts it.

An uncorrectable MR entry is reported (cause 5) and kept. An uncorrectable
default word is reported (cause 4) and rewritten with the encoded reset value
of its kind unless the write-back is dropped. The report is made in g + 2
whether or not the write-back is dropped. When an APB or engine read reports
an uncorrectable word of the same table in g + 2, that report is the one
passed on and the step's report is lost. The fault is entered either way.

Register map
------------

Every register is 32 bits at a word-aligned byte address. Reserved bits read
0 and ignore writes. Access types: RW read-write, RO read-only, W1C write 1 to
clear, WO write-only (reads 0), W1S write 1 to set.

APB transfers
~~~~~~~~~~~~~

Every access to a register, the MR table, the default table or the active
window completes with exactly one wait state: ``apb_pready`` is low in the
first access-phase cycle and high in the second. A shadow-window access waits
for its bank (see Ordering) and completes at least three cycles after the
access phase starts.

``apb_pslverr`` is raised with ``apb_pready``, and the access has no effect,
when:

* the address is not word aligned, or hits no register or table entry of this
  build (a set point, channel, kind or slot beyond the parameters, an
  undefined slot, or a hole);
* a write has ``apb_pstrb`` other than ``4'hF``;
* a write targets an RO register or the active window;
* a write targets the default table while ``CTRL.LOCK`` is 1;
* a write to ``TRAIN_CFG`` has an even or zero ``PASSES`` field;
* a shadow write targets the set point of a handshake in progress (being
  trained or loaded). A handshake to an index of ``NUM_FSP`` or more trains
  and loads nothing, so it refuses no shadow write;
* a read of a shadow, default-table or MR-table word finds it uncorrectable
  (the read data is the uncorrected data bits, and the safe state follows).

Registers
~~~~~~~~~

==================== ====== ====== ===============================================
Name                 Offset Access Fields (reset value)
==================== ====== ====== ===============================================
``ID``               0x000  RO     0x4D525701
``PARAM``            0x004  RO     [7:0] NUM_CH, [15:8] L, [24:16] T, [31:28] NUM_FSP
``CTRL``             0x008  RW     [0] LOCK (W1S, cleared by reset only),
                                   [1] TRACK_EN (0), [2] GATE_TRACK_EN (0)
``STATUS``           0x00C  RO     [0] INIT_DONE, [1] FAULT, [2] HS_BUSY,
                                   [3] TRAINING, [10:8] ACTIVE_FSP,
                                   [11] DFI_COMPLETE
``IRQ_STATUS``       0x010  W1C    [0] FAULT, [1] TRAIN_DONE, [2] TRAIN_ERR,
                                   [3] FREQ_ERR, [4] PHYUPD_TIMEOUT, [5] SBE,
                                   [6] RSP_ERR, [7] DELTA_SAT, [8] OSC_REJECT
``IRQ_ENABLE``       0x014  RW     same bits as IRQ_STATUS (0)
``COMMAND``          0x018  WO     [0] FAULT_CLEAR
``FAULT_INFO``       0x01C  RO     [2:0] cause, [6:4] set point, [9:8] channel,
                                   [22:16] slot, kind or entry index
``SP_VALID``         0x020  W1C    [NUM_FSP-1:0] set point trained (0)
``TRAIN_STATUS``     0x024  RO     [7:0] step error per step, [8] timeout,
                                   [10:9] timeout channel, [14:12] set point
``SBE_COUNT``        0x028  RO/WC  [7:0] shadow, [15:8] active, [23:16] default
                                   table, [31:24] MR table; saturating; any
                                   write clears all four
``PHYUPD_TIMEOUTS``  0x02C  RO/WC  [15:0] phyupd timeouts, saturating; any write
                                   clears it
``SCRUB_CFG``        0x030  RW     [15:0] INTERVAL, cycles between scrub steps,
                                   0 stops the scrubber (0x0100)
==================== ====== ====== ===============================================

Fault causes: 1 lockstep mismatch, 2 shadow word, 3 active word, 4 default
table, 5 MR table. ``FAULT_INFO`` holds the first fault since the last clear.

``SBE_COUNT`` and ``PHYUPD_TIMEOUTS`` are written without PSLVERR, so they
count as writable for the PSLVERR rules.

Per-set-point configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Set point ``f`` has eight registers at ``0x040 + 0x20 * f``. Every field is
RW.

================== ====== ================================================== ================
Name               Offset Fields                                             Reset
================== ====== ================================================== ================
``RATE``           0x00   [12:0] data rate in MT/s                           4266
``TRAIN_CFG``      0x04   [7:0] STEP_EN, [10:8] PASSES, [23:16] SETTLE       0x000803FF
``EYE_CFG``        0x08   [7:0] COARSE_STEP, [15:8] MIN_RUN                  0x00000408
``GATE_CFG``       0x0C   [15:0] GATE_START, [23:16] GATE_POINTS             0x00080000
``STEP_LIMIT``     0x10   [23:0] cycle limit of one training step            200000
``UPD_CFG``        0x14   [11:0] TPHYUPD_RESP, [23:12] TCTRLUPD_MAX          0x00040100
``TRACK_CFG``      0x18   [15:0] INTERVAL, [31:16] OSC_RUNTIME               0x02001000
``OSC_K``          0x1C   [23:0] K                                           0x100000
================== ====== ================================================== ================

Set point ``f`` has four more registers at ``0x140 + 0x10 * f``.

================== ====== ================================================== ================
Name               Offset Fields                                             Reset
================== ====== ================================================== ================
``SCAN_CFG``       0x0    [7:0] SCAN_POINTS, [17:16] PATTERN                 0x00000020
``RD_VREF_CFG``    0x4    [6:0] START, [14:8] STEP, [19:16] POINTS           0x00060820
``WR_VREF_CFG``    0x8    [6:0] START, [14:8] STEP, [19:16] POINTS           0x00060810
``OSC_CFG``        0xC    [14:0] WINDOW, [31:16] GATE_WAIT                   0x04000100
================== ====== ================================================== ================

``STEP_EN`` bit ``n`` enables training step ``n`` (table in Training).
``PASSES`` is P, odd, 1 to 7. ``SETTLE`` is the number of cycles between the
last trim write of a probe and its first command. ``MIN_RUN`` is F and
``COARSE_STEP`` is S, both in taps. ``GATE_START`` is a delay word, and
``GATE_POINTS`` is the number of coarse gate points. ``SCAN_POINTS`` is N of
the CA, WL and per-bit scans. ``PATTERN`` selects the FIFO data: 0 PRBS7,
1 PRBS15, 2 aggressor-victim; 3 acts as 0. A Vref grid register gives the
coarse grid of a 2D step. ``WINDOW`` is the oscillator plausibility window
in counts either side of the baseline. ``GATE_WAIT`` is the number of cycles
a gate step may wait for a window before gate tracking asks for one (see
Gate tracking).

Tables and windows
~~~~~~~~~~~~~~~~~~

====================== ====================================== ======
Window                 Address of an entry                    Access
====================== ====================================== ======
MR table               ``0x200 + 4 * i``, i = 0 to 31         RW
Default table          ``0x300 + 0x40 * f + 4 * kind``        RW
Active bank            ``0x1000 + 0x200 * ch + 4 * slot``     RO
Shadow bank            ``0x4000 + 0x1000 * ch + 0x200 * f     RW
                       + 4 * slot``
====================== ====================================== ======

Table and window entries hold the 16 data bits in [15:0]. An MR table entry
is ``{addr[15:8], opcode[7:0]}``. Reads return the corrected data. A write
stores the data with freshly computed check bits.

A table read that finds a single-bit error writes the corrected codeword back
at the end of A1 + 1, and ``SBE_COUNT`` and ``IRQ_STATUS.SBE`` hold the
correction from A1 + 3. A default word found uncorrectable is rewritten with
the encoded reset value of its kind at the end of A1 + 1. The write-back is
dropped, and the read counts nothing, when anything else writes the word at
the end of A1. At the end of A1 + 1 an APB write, an engine MR read
correction and a correction or repair of the active row override it, and the
read again counts nothing. A table scrub write-back in that cycle is the one
overridden. The word keeps the other write, which is counted by its own
source.

The MR table resets to zero. The default table resets to the kinds' reset
values in every set point.

MR table entries used by the block:

===== ============== ====================================================
Entry Name           Use
===== ============== ====================================================
0     CBT_ENTER      MRW entering command-bus training
1     CBT_EXIT       MRW leaving it
2     WL_ENTER       MRW entering write leveling
3     WL_EXIT        MRW leaving it
4     CA_VREF        CA Vref MRW, code inserted in opcode bits 6:0
5     WR_VREF        write Vref MRW, code inserted in opcode bits 6:0
6     RDQCAL_LO      MRW of the calibration pattern, transfers 0 to 7
7     RDQCAL_HI      MRW of the calibration pattern, transfers 8 to 15
8     RDQCAL_INV     MRW of the calibration invert mask, DQ bit 0 to 7
9     OSC_LSB        MRR of the oscillator count, low byte
10    OSC_MSB        MRR of the oscillator count, high byte
===== ============== ====================================================

A Vref MRW carries ``{opcode[7], code[6:0]}`` with ``opcode`` from the entry
and ``code`` from the CA_VREF or WR_VREF word of the active bank.

Interrupts
~~~~~~~~~~

An ``IRQ_STATUS`` bit is set by its event: FAULT at safe-state entry,
TRAIN_DONE when a training ends other than by safe-state entry, before its
words are mirrored and ``SP_VALID`` is set (``SP_VALID`` is final once
``STATUS.HS_BUSY`` is low), when a restore is stopped by a step limit, or when
the recovery commands time out, TRAIN_ERR when such a job ends with a step
error or a timeout, FREQ_ERR on an out-of-range handshake,
PHYUPD_TIMEOUT on a phyupd timeout, SBE on any corrected single-bit error,
RSP_ERR on a response beat that no command is owed (see Owed responses),
DELTA_SAT when a delta saturates a word (see Update windows), OSC_REJECT
when oscillator tracking rejects a count (see Drift tracking). ``irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

DFI handshake
-------------

Init and frequency change share one handshake. ``dfi_frequency`` is sampled
in the cycle ``dfi_init_start`` is first seen high.

First init. After reset, ``dfi_init_complete`` is low. When
``dfi_init_start`` is high and the init sweep has ended, the block starts the
job at once. It raises ``dfi_init_complete`` when the job ends.

Frequency change. With ``dfi_init_complete`` high, a rising
``dfi_init_start`` makes the block drop ``dfi_init_complete`` in the next
cycle. The controller may then change the clock. The block waits for
``dfi_init_start`` to fall, and only then loads trims or issues commands.
It raises ``dfi_init_complete`` when the job ends, which is never while
``dfi_init_start`` is still high. A new handshake needs ``dfi_init_start`` to
be seen low after the previous one.

The job, for a sampled index ``f``:

1. ``f >= NUM_FSP``: ``IRQ_STATUS.FREQ_ERR`` is set, the active set point and
   the trims stay as they are, and the handshake completes.
2. Otherwise pending mirror writes of the active set point are drained to
   shadow, and ``f`` becomes the active set point.
3. With the fault latched, ``f``'s defaults are loaded into every channel,
   and the handshake completes.
4. With ``SP_VALID[f]`` set, ``f``'s words are bulk loaded from shadow into
   every channel, the restore routine sends each channel's CA Vref and write
   Vref MRWs, and the handshake completes. A restore stopped by a step limit
   ends as a stopped training does: the reported channel's defaults are
   loaded, ``SP_VALID[f]`` is cleared, so that the next handshake to ``f``
   trains it, and ``TRAIN_STATUS`` is written with the timeout, the channel
   and ``f``. The other channels keep their words, with the closing-pass
   writes and gate steps made before the stop. A shadow word of ``f`` holds
   its value from before the job, or the value of the job's last write to
   that word if it was mirrored before the stop (see Stores). Software must
   not rely on either, because ``SP_VALID[f]`` is clear.
5. Otherwise ``f``'s defaults are loaded into every channel and ``f`` is
   trained. A training that ends without a timeout mirrors every word of
   ``f`` to shadow and then sets ``SP_VALID[f]``. A training stopped by a
   step limit loads that channel's defaults, leaves ``SP_VALID[f]`` clear and
   sets ``TRAIN_STATUS.timeout``. Either way the handshake completes.

Safe-state entry during a job ends the job at once: the defaults of the
active set point are loaded and the handshake completes.

Recovery commands. A job ended by safe-state entry or by a step limit, and
every handshake while the fault is latched, may leave the DRAM in a training
mode or at a trial Vref. Before ``dfi_init_complete`` rises in these cases,
a recovery sequencer outside the engines sends, for every channel in
ascending order, MRWs of the CBT_EXIT and WL_EXIT entries and then the CA
Vref and write Vref MRWs with the target's default codes. A command that
was on offer when the engines stopped stays on offer until it is taken, and
the recovery commands follow it. Its response is stale whenever it is taken,
also in a later job (see Owed responses). A recovery command waits while its
channel has a stale response or drains, and that wait ends within the drain
bound of Owed responses. If a command is not taken within ``STEP_LIMIT``
cycles of being offered on the port, it stays on offer, the remaining
recovery commands are skipped, ``TRAIN_STATUS.timeout`` is set and the
handshake completes.

Closing pass on restore. After the restore MRWs, a bulk-load handshake runs
the closing pass of the training (a fine gate re-centre of every channel over
a range that covers the drift since the set point was last active, then the
oscillator correction of every channel), so traffic does not start with the
drift accumulated while the set point was inactive.

Restore routine. For each channel in ascending order: an MRW with the
CA_VREF entry's address and ``{opcode[7], CA_VREF word[6:0]}``, then an MRW
with the WR_VREF entry's address and ``{opcode[7], WR_VREF word[6:0]}``, each
with ``cmd_req_last`` set and zero data. After the last MRW the block waits
``SETTLE`` cycles before the handshake completes.

The restore MRWs of all channels and the ``SETTLE`` wait after them count as
one step for the step limit, timed from its first cycle whatever ``STEP_EN``
holds. A limit reached in cycle ``t`` of this step reports channel
``min(n, NUM_CH - 1)``, where ``n`` is the number of channels whose WR_VREF
MRW was taken before cycle ``t - 1``, so a limit in the ``SETTLE`` wait
reports channel ``NUM_CH - 1``. The closing pass counts its steps as in a
training job (see Training, closing pass).

Update windows
--------------

A channel's window is open while ``dfi_phyupd_req`` and ``dfi_phyupd_ack``
are both high, or ``dfi_ctrlupd_req`` and ``dfi_ctrlupd_ack`` are both high.
Active trims change only:

* by training writes, while a training or restore job runs (the restore job
  writes only in its closing pass);
* by a gate step of a channel that the closing pass has handed to gate
  tracking, while that job runs (see Gate tracking);
* by a bulk or default load, inside a handshake;
* by a drift or gate step, inside an open window of that channel;
* by the default load at safe-state entry, at any time.

A window may be requested or acknowledged on a channel only while the
handshake is idle (``dfi_init_complete`` high and ``STATUS.HS_BUSY`` low),
``dfi_init_start`` is low, the fault is not latched and ``SP_VALID`` of the
active set point is set. ``dfi_phyupd_req`` comes from a flop, so it can be
high in the cycle in which ``dfi_init_start`` is first seen, and it is low
from the next. A window that is open in the cycle
``dfi_init_start`` is first seen high stays open in that cycle and closes
from the next one, so the lane operation of that cycle completes and the
rest is dropped (see Drift tracking).

``dfi_phyupd_req`` is raised only by drift tracking, for an oscillator
measurement or for a gate request (see Gate tracking). Once raised it stays
high until the tracker ends its request, until the window is no longer
allowed, or until it has been high without ``dfi_phyupd_ack`` for
``max(TPHYUPD_RESP, 1)`` cycles. A cycle with ``dfi_phyupd_ack`` high restarts
that count. On the time-out the request is withdrawn, ``PHYUPD_TIMEOUTS``
increments by one and ``IRQ_STATUS.PHYUPD_TIMEOUT`` is set. A request that the
tracker ends in the cycle in which it would time out is withdrawn without a
time-out. Time-outs of several channels in one cycle are counted one per
cycle, so each adds one. The request of that channel is raised again only
after the tracker has dropped it for at least one cycle, that is for its next
measurement or its next gate request. A request withdrawn at a handshake or a
fault sets nothing.

``dfi_ctrlupd_ack`` is raised only while that channel has a step pending,
and is dropped after the step has been applied or after
``max(TCTRLUPD_MAX, 1)`` cycles, whichever is first. The acknowledge comes
straight from a flop, so it falls in the cycle after ``dfi_ctrlupd_req`` is
seen low and can be high in the first cycle in which the request is low.
The window is open only while request and acknowledge are both high, so no
lane operation happens in that cycle. One request is acknowledged at most
once. A controller that drops
``dfi_phyupd_ack`` or ``dfi_ctrlupd_req`` while the window is open ends the
window at once. No lane operation happens in a cycle in which the window is
closed, so the operations already applied stay and the rest stays pending.

Deltas
~~~~~~

A delta moves one lane of one channel by a signed step ``s`` of -4 to +4
taps, in one cycle. A write DQ delta adds ``s`` to the eight WR_DQ words of
the lane and to its WR_OFS word. A gate delta adds ``s`` to the lane's GATE
word and to its GATE_OFS word. The trim bus shows the new delays two cycles
after the delta, and the offset words can be read from the same cycle as the
words they track.

A delay word is moved as a linear position ``p = ui * T + tap``. A result
below 0 gives ``{0, 0}``, and a result above ``256 * T - 1`` gives
``{255, T - 1}``. An offset word is a signed 16-bit count and saturates at
``0x7FFF`` and ``0x8000``. A delta whose exact result for any word it
writes falls outside that word's range sets ``IRQ_STATUS.DELTA_SAT``, which
stays set until software clears it. A dropped delta (see Stores) sets
nothing. The
result for a delay word whose tap field is ``T`` or more (only software can
write one) is not specified.

Drift tracking
--------------

Two loops keep the trims of the active set point centred between
handshakes. Oscillator tracking reads the DRAM's DQS oscillator and moves the
write DQ delays of every lane by the change of the write DQS-to-DQ delay
since the baseline. Gate tracking moves each lane's read gate by one tap
when the PHY's gate monitor keeps reporting the burst early or late. Both
change trims only by lane operations (see Deltas), inside an open window of
the channel or, for gate steps in the closing pass, while the job runs.

Oscillator tracking runs while ``CTRL.TRACK_EN`` is 1, no handshake is in
progress (``STATUS.HS_BUSY`` low) and the fault is not latched. Gate
tracking runs under the same conditions with ``CTRL.GATE_TRACK_EN`` in place
of ``TRACK_EN``. During a handshake it also runs on a channel that the
closing pass of the running job has handed over (see Gate tracking), but
only while ``GATE_TRACK_EN`` is 1 and the fault is not latched. Gate
tracking runs per channel.
While a loop is not running on a channel it holds no request, no pending
step, no vote and no hold there, and a measurement in progress is cancelled. A
handshake is in progress from the cycle after ``dfi_init_start`` is seen,
so ``dfi_init_start`` clears votes, pending steps and requests, and the
request it withdraws sets no time-out flag. Safe-state entry does the same.

Interval
~~~~~~~~

An interval timer counts the cycles in which oscillator tracking runs.
Every channel becomes due for a measurement in the first cycle of a run and
again every ``max(INTERVAL, 1)`` cycles after it (``TRACK_CFG.INTERVAL``).
A run starts when the handshake ends, so the first cycle of a run is the
cycle in which ``dfi_init_complete`` rises (or the first cycle after
``TRACK_EN`` is written to 1 with no handshake in progress). A channel that
becomes due while it is already due stays due once.

Measurement
~~~~~~~~~~~

Every channel is measured on its own, and the measurements of different
channels overlap, so the oscillator runs of all channels can share the
same ``OSC_RUNTIME``. A channel that is due and has no measurement in
progress starts one in that cycle:

1. ``c`` stops being due, and ``dfi_phyupd_req[c]`` rises two cycles later
   (if a window is allowed, see Update windows).
2. In the cycle after the window of ``c`` is first seen open, every pending
   write step of ``c`` is dropped and the channel asks for its start. The
   start issues OSC_START to ``c``.
3. ``OSC_RUNTIME`` cycles (``TRACK_CFG.OSC_RUNTIME``) after the OSC_START
   was taken, the channel asks for its read. The read takes the channel's
   OSC_BASE word and the lanes' WR_OFS words and issues an MRR of the
   OSC_LSB entry and an MRR of the OSC_MSB entry, as in the OSC training
   step.
4. The count is checked and converted (below), and the steps are applied
   while the window is open.
5. The measurement ends when ``c`` has no pending write step left after
   the steps are applied, or when the count is rejected.
   ``dfi_phyupd_req[c]`` is low from the third cycle after the last write
   step of the measurement, and from the fifth cycle after the response
   beat of the second MRR when the count is rejected. A measurement that
   computes no step drops the request within ``48 * NUM_CH`` cycles of the
   last response beat of the second MRR.

Starts and reads of different channels take turns on the command port, one
at a time, and their order between channels is free. The commands of one
channel keep the order above, and the channel's two MRRs follow each other
with no command of another channel between them. Each command is first
offered in a cycle in which the window of its channel is open, and then
stays on offer until it is taken. Conversions of different channels are
done one at a time.

A measurement also ends, without flag, when the channel gives up its
window. The channel counts the consecutive cycles in which it holds a
request (a measurement in progress or a gate request) and its window is
closed. The count restarts in every cycle in which the window is open or the
channel holds no request, and the channel gives up in the cycle in which the
window has been closed for ``max(TPHYUPD_RESP, 1) + 2`` such cycles. By then
the request has timed out (see Update windows). A give-up does not restart
the count, so a measurement that starts in the cycle of a give-up is given
up in the next cycle unless its window is open then. A give-up ends the
measurement and the gate request of the channel together. A read not yet finished is
cancelled: a command already on offer stays on offer until it is taken, no
further command of that measurement follows, and the responses it is owed
are consumed and dropped. A conversion not yet finished computes no step.
Write steps already computed stay pending. The channel is measured again when it is next due, so a controller that
withholds ``dfi_phyupd_ack`` sees one request per interval. The other
channels' measurements go on.

Check and conversion
~~~~~~~~~~~~~~~~~~~~

The count is ``n = {MSB[6:0], LSB[7:0]}`` (bits 7:0 of each MRR response).
The OSC_BASE word holds the baseline count ``b = OSC_BASE[14:0]`` and its
valid flag ``OSC_BASE[15]``. The count is rejected when any of these holds:

* ``OSC_BASE[15]`` is 0;
* ``n = 0`` or ``b = 0``;
* ``|n - b|`` is greater than ``OSC_CFG.WINDOW``.

A rejected count gives no step on any lane of the channel and sets
``IRQ_STATUS.OSC_REJECT``.

Otherwise the write DQS-to-DQ delay is estimated at both counts. With
``K = OSC_K.K`` (24 bits), the estimate of a count ``x`` is the unsigned
32-bit quotient

.. code-block:: text

   E(x) = floor(K * 256 / x)

that is a delay in taps with 8 fraction bits. It is computed by a restoring
divider, one quotient bit per cycle. The desired offset of the channel is

.. code-block:: text

   desired = floor((E(n) - E(b) + 128) / 256)

which is ``E(n) - E(b)`` in whole taps with halves rounded up (towards
positive). The difference and the result are signed and never overflow.

Each lane ``l`` of the channel reads its applied offset ``a[l]``, the WR_OFS
word taken as a signed 16-bit number, and gets the step

.. code-block:: text

   step[l] = min(4, max(-4, desired - a[l]))

A lane with ``step[l]`` not 0 has a pending write step of ``step[l]``. A
write step moves all eight WR_DQ words of the lane and its WR_OFS word by
``step[l]`` in one cycle (see Deltas). Because the offset word keeps what
was applied, a step cut short by a closed window is made up by the next
measurement.

Gate tracking
~~~~~~~~~~~~~

Every lane has a signed vote. A ``phy_gate_late`` pulse adds one and a
``phy_gate_early`` pulse subtracts one, so both in one cycle cancel. When
the vote reaches +8 the lane gets a pending gate step of +1 tap, and at -8
one of -1 tap, and the vote is cleared. A lane has at most one pending gate
step. From the cycle the step becomes pending until it has been applied and
64 more cycles have passed, the vote stays at 0 and samples are ignored.
Exactly, a sample of cycle ``t`` counts only while the lane has no pending
gate step and ``t > a + 64``, where ``a`` is the cycle in which the lane's
last gate step since the loop last started on the channel was applied. The
step is pending from the cycle after the sample that brings the vote to +8
or -8.

A gate step is applied in any open window of the channel, a phyupd window
or a ctrlupd window.

Gate request. A channel has a gate step waiting while any of its lanes has a
pending gate step, the cycle in which the step is applied included. Let
``w`` be the first cycle of a stretch of consecutive cycles in which the
channel has a gate step waiting, gate tracking runs on the channel, no
handshake is in progress and the channel holds no gate request. A give-up
of the channel, of a measurement or of a gate request, ends a stretch, and
the cycle after it starts a new one. The channel holds its gate request
from cycle ``w + max(GATE_WAIT, 1)`` (``OSC_CFG.GATE_WAIT`` of the active
set point) until the cycle after the last cycle in which it has a gate step
waiting, so ``dfi_phyupd_req[c]`` rises in cycle
``w + max(GATE_WAIT, 1) + 1`` (if a window is allowed) and, unless a
measurement holds it, is low from the third cycle after the last gate step
was applied. A request that times out follows the rules of Update windows:
``PHYUPD_TIMEOUTS`` and ``IRQ_STATUS.PHYUPD_TIMEOUT`` as for a measurement,
and the channel gives up (see Measurement). The step stays pending, so the
channel holds its gate request again from ``max(GATE_WAIT, 1)`` cycles after
the new stretch starts. A controller that never acknowledges therefore sees
the request rise every ``max(GATE_WAIT, 1) + max(TPHYUPD_RESP, 1) + 2``
cycles while the step waits.

Tracking during a job. In a training or restore job with OSC enabled, the
closing pass hands each channel to gate tracking right after the re-centre
of its gate (see Training). Gate tracking then runs on channel ``c`` from
the cycle after the training write of the channel's last re-centred word
(the GATE word of lane ``L - 1``) until the handshake ends, and from there
on without a break as described above. The hand-over does not enable the
loop. It runs only while ``CTRL.GATE_TRACK_EN`` is 1 and the fault is not
latched, so with ``GATE_TRACK_EN`` at 0 (its reset value) a handed-over
channel counts no sample and the job moves no gate after its re-centre.
Votes, settle times and pending steps follow the rules above.

While the job runs, a pending gate step of a handed-over channel ``c`` is
applied as a lane operation without a window, in any cycle ``a`` in which no
command of ``c`` is on offer in cycle ``a`` or ``a + 1`` and ``c`` owes no
response (see Owed responses) in cycle ``a - 1`` or ``a``. The gate moves in
cycle ``a + 2`` (see Deltas), so it never moves while ``c`` owes a response
or in the cycle after the last beat of one. In the oscillator correction a
step of ``c`` therefore waits around each OSC_START and MRR of ``c``, while
steps of other channels go on. The step lands like any other delta, so it
moves the GATE_OFS word as well. The job runs up to and including the third
cycle after its last training write (the OSC_BASE word of channel
``NUM_CH - 1``). A step that is still pending after that waits for a window
as above. No gate request is raised during a handshake. Every gate step of
a job stopped by a step limit shows on the trim bus before the stop's
default load.

Lane operations
~~~~~~~~~~~~~~~

A lane operation applies one pending step of one lane. At most one is
applied per cycle, and only in a cycle in which its loop is running on the
channel and the channel's window is open, or, for a gate step during a job,
the channel has been handed to gate tracking, the job runs and the channel's
commands allow it (see Gate tracking). Among the lanes of all channels that
qualify, the lowest channel goes first, then the lowest lane, and a lane's
gate step goes before its write step. The step leaves pending at the end of
the cycle in which it is applied, and the operation lands as described in
Deltas.

``dfi_ctrlupd_ack`` sees a channel as having a step pending while any of
its lanes has a pending gate or write step.

Training
--------

A training job runs the enabled steps for channel 0, then channel 1 and so
on, and then the closing pass. All lanes and bits of a channel are trained
in parallel. Every trim the job writes starts from the target's defaults
(loaded before the job starts), so a step that is disabled leaves its kinds
at their defaults.

==== ========== ===============================================
Bit  Step       Trims
==== ========== ===============================================
0    CA         CA delay, at the CA Vref
1    WL         write-leveling DQS delay
2    GATE       read gate delay
3    RD_DQ      read DQ delay per bit
4    RD_2D      receiver Vref per lane, then read DQ delay per bit
5    WR_DQ      write DQ delay per bit
6    WR_2D      write Vref, then write DQ delay per bit
7    OSC        oscillator baseline, and the closing pass
==== ========== ===============================================

Every step has the cycle limit ``STEP_LIMIT``, counted from the step's first
cycle in a channel. A step that reaches it stops the job (see DFI handshake).
A unit for which a search finds nothing gets its default, bit ``n`` of
``TRAIN_STATUS`` is set for step ``n``, and the job goes on.

Units and scan settings
~~~~~~~~~~~~~~~~~~~~~~~

A unit is what one search result belongs to. Unit ``u`` of a per-bit step is
DQ ``u`` of the channel (lane ``u / 8``, bit ``u % 8``), with slot
``32 * (u / 8) + offset + u % 8``.

======== ======== ================= ============== =============== ===============
Step     Units    Kind searched     R0             S               N
======== ======== ================= ============== =============== ===============
CA       1        CA_DLY            0              ``COARSE_STEP`` ``SCAN_POINTS``
WL       L lanes  WL_DQS            0              ``COARSE_STEP`` ``SCAN_POINTS``
GATE     L lanes  GATE              ``GATE_START`` one UI (T)      ``GATE_POINTS``
RD_DQ    8L bits  RD_DQ             0              ``COARSE_STEP`` ``SCAN_POINTS``
RD_2D    8L bits  RD_DQ             0              ``COARSE_STEP`` ``SCAN_POINTS``
WR_DQ    8L bits  WR_DQ             0              ``COARSE_STEP`` ``SCAN_POINTS``
WR_2D    8L bits  WR_DQ             0              ``COARSE_STEP`` ``SCAN_POINTS``
======== ======== ================= ============== =============== ===============

F is ``MIN_RUN`` and P is ``PASSES`` in every step. The gate search runs
without rescans, and every other search runs with them, except the searches
at the grid points of a 2D step.

A jitter of up to ``j`` taps either side of an edge makes the positions
from ``j`` below the edge to ``j - 1`` above it pass their vote by chance,
so ``MIN_RUN`` must be at least ``2j`` for the edge count to take in the
whole band. The settings below meet the centring figure against a device
whose jitter at 4266 MT/s is up to ``T / 32`` taps (``T`` 64 or more):

=============== ======== =============== ============
``TAPS_PER_UI`` P        ``COARSE_STEP`` ``MIN_RUN``
=============== ======== =============== ============
64 (default)    3 to 7   8               4
256             7        32              16
=============== ======== =============== ============

``PASSES`` 1 is accepted but takes no vote, so one noisy compare inside an
eye can split its coarse run and move the centre by several taps.

Probes
~~~~~~

A probe writes the trims under test, waits ``SETTLE`` cycles after the last
write, issues P passes back to back (each command waits only for
``cmd_req_ready``), and collects the P responses. A unit passes a pass when
every transfer of its data matches the expected data (per step, below). It
passes the probe when it passes more than ``P / 2`` of the passes. No trim
of the step changes while a response of the probe is outstanding.

Trim writes of a probe, in this order:

* every coarse probe is one channel-wide write of the kind, with the slot of
  that kind in lane 0;
* every fine probe is one word write per unit of the mask, in ascending unit
  order, even when its units sit at one position;
* the CA step has one unit and always makes one word write of slot 21.

A pass is one command, except in the write steps, where it is a FIFO_WR of
two beats followed by a FIFO_RD.

One-dimensional eye search
~~~~~~~~~~~~~~~~~~~~~~~~~~

The search finds, for every unit, the window of positions at which it
passes. Positions are linear tap counts. A search runs in passes. The first
pass uses ``R0``, ``S``, ``N`` and ``F`` from the table above and every unit
of the step.

1. Coarse scan. Every unit of the pass is probed at ``c_k = R0 + k * S`` for
   ``k = 0 .. N - 1``, all units at one position per probe.
2. Runs. A run is a maximal set of consecutive ``k`` at which the unit
   passes. It qualifies when it has at least ``max(1, ceil(F / S))`` points.
   The unit's chosen run ``[k1, k2]`` is the qualifying run with the most
   points, the lowest ``k1`` on a tie. In the WL step it is instead the
   qualifying run with the lowest ``k1`` of 1 or more, so that the result is
   the first 0-to-1 transition of the sweep after a failing coarse point. A
   unit with a chosen run is found in this pass, and ``m = floor((c_k1 +
   c_k2) / 2)`` is its split point.
3. Left fine scan. Each unit found in this pass is probed at the
   ``S + 2F - 1`` positions ``c_k1 - S - F + 1`` to ``c_k1 + F - 1`` in
   ascending order, one probe per position with every such unit at its own
   position.
   Only the positions up to ``a_L = min(c_k1 + F - 1, m)`` are counted. If
   the unit passes ``n_L`` of the counted probes, its left edge is
   ``a_L + 1 - n_L``.
4. Right fine scan. Each unit found in this pass is probed at
   ``c_k2 - F + 1`` to ``c_k2 + S + F - 1`` in ascending order. Only the
   positions from ``a_R = max(c_k2 - F + 1, m + 1)`` on are counted. If the
   unit passes ``n_R`` of them, its right edge is ``a_R + n_R - 1``.
5. Rescan. In a search with rescans, when some unit of the step has not been
   found in any pass and ``S`` is 2 or more, another pass runs over exactly
   those units with ``S' = floor(S / 2)`` and ``N' = min(2N - 1, 255)`` from
   the same ``R0``. Otherwise the search ends.
6. Result. For a found unit, the width is ``right - left + 1``, which is 0 or
   more, and the centre is ``floor((left + right) / 2)``. A unit that is not
   found has width 0.

The edges are counted rather than searched because near an edge a position
passes its vote by chance. When the jitter is symmetric about the edge and
its whole band lies within the counted positions, the count places the edge
without bias, and a single chance vote moves it by one tap. Positions outside
the counted range are taken as failing on the outer side and passing on the
inner side. The scan reaches F below the failing coarse point ``c_k1 - S``,
because that point may itself lie in the jitter band and have failed by
chance. The split point keeps the two counts apart when the eye is narrower
than the fine scans, and the inner end ``c_k1 + F - 1`` (or
``c_k2 - F + 1``) bounds the count in a wide eye, so F must be at least the
width of the jitter band for the count to reach past it on both sides.

A chosen run of one coarse point puts the split point at that point. When
it lies within the jitter band of an edge, chance votes on the far side of
the split are counted for the wrong edge, and both edges move by up to
about ``j / 4`` taps in the same direction. The eyes of the centring figure
span several coarse points, so this concerns only eyes narrower than about
``2S``.

For even ``S`` the grid of a rescan is the grid of the pass before merged
with its midpoints. Every point of it is probed again, so no earlier result
is kept and a noisy point can come out differently the second time. A unit
found in a pass keeps its edges from that pass and is not probed again.

A scan position below 0 is not probed and counts as a fail. A fine-scan
probe in which no unit has a position at or above 0 is skipped. The
configuration must keep every other position at or below ``256 * T - 1``,
and ``MIN_RUN``, ``SCAN_POINTS``, ``GATE_POINTS`` and ``COARSE_STEP`` at 1 or
more, with ``COARSE_STEP`` at most ``T``; the result is not specified for
other values.

Two-dimensional search
~~~~~~~~~~~~~~~~~~~~~~

The 2D steps choose a Vref code for each group of units: in RD_2D a group is
a lane (its receiver Vref, the lane's RD_VREF word), and in WR_2D the whole
channel is one group (the DRAM's write Vref, the channel's WR_VREF word). A
grid point is a Vref code for every group, and measuring it means setting
the Vrefs and running a search without rescans over the units of the
groups taking part. A group's score at a point is the smallest width among
its units. A group keeps the first point with its highest score (a later
point replaces it only with a strictly higher score). Codes are clamped to
0 to 127.

1. Coarse grid. Points ``V0 + j * VS`` for ``j = 0 .. VN - 1`` (``START``,
   ``STEP`` and ``POINTS`` of the step's Vref grid register), every group at
   the same code, every group taking part.
2. Repeat. If a group has score 0 after the coarse grid, the coarse grid is
   measured once more with the 1D step ``S' = max(1, floor(S / 2))`` and
   ``N' = min(2N - 1, 255)``, with only the groups at score 0 taking part.
   The fine grid then also uses ``S'`` and ``N'``.
3. Fine grid. With ``q = max(1, floor(VS / 4))``, the points
   ``b + i * q`` for ``i = -3, -2, -1, 1, 2, 3`` in that order, where ``b`` is
   the group's best code, with every group whose score is above 0 taking
   part, each at its own code.
4. Choice. A group with a score above 0 takes its best code. A group at score
   0 keeps its default code and sets the step's error bit.
5. Final search. The chosen codes are set, and a search with rescans over
   every unit of the step (with the step's own ``S`` and ``N``) gives the
   delay words.

Setting the Vrefs of a point:

* RD_2D: if every group taking part is at one code, one channel-wide write
  of RD_VREF, otherwise one word write of RD_VREF per lane taking part in
  ascending lane order. The probe's own ``SETTLE`` covers the Vref.
* WR_2D: an MRW with the WR_VREF entry's address and
  ``{opcode[7], code}``, followed by ``SETTLE`` idle cycles.

The final code of RD_2D is written with one word write per lane, lane 0
first. The final code of WR_2D is written to the WR_VREF word with a word
write of slot 23 and then sent by the same MRW and ``SETTLE`` wait. Every
Vref word a 2D step writes holds its 7-bit code in bits 6:0 and zeros above,
and a group at score 0 is written with bits 6:0 of the word read at the start
of the step.

Steps
~~~~~

Every step first reads the current words of the kinds it writes, which
are their defaults unless an earlier step of the job trained them. In every
step the result of a found unit is written with one word write per unit in
ascending unit order, and a unit that was not found gets the word read at
the start of the step.

CA. An MRW of the CBT_ENTER entry, then an MRW of the CA_VREF entry with
the code of the active CA_VREF word, then the search over the CA delay with
CBT_PAT commands, the result (the centre) written to slot 21, and an MRW of
the CBT_EXIT entry. The command of pass ``i`` (0 to P-1) of a probe carries
``cmd_req_mr_opcode = 0x5A`` for even ``i`` and ``0xA5`` for odd ``i``. The
unit passes it when bits 7:0 of the response beat equal that opcode.

WL. An MRW of the WL_ENTER entry, the search over the DQS delays with
WL_PULSE commands, the results written, and an MRW of the WL_EXIT entry. A
lane passes a WL_PULSE when all 64 bits of its lane in the response beat are
1. The result of a lane is its left edge (the 0-to-1 transition of the
feedback), not the centre. The feedback is periodic in the DQS delay, with
a 0-to-1 transition every clock period, and the lane must lock onto the
first one after ``R0``. A run that starts at ``R0`` is already high there
and shows no transition, so the WL step takes the first qualifying run
after a failing coarse point rather than the largest one (see
One-dimensional eye search). A lane whose only qualifying run starts at
``R0`` is not found. A lane that passes every probe of its left fine scan
has shown no transition either (a coarse point in the high phase failed by
chance), so it too gets its default and sets bit 1 of ``TRAIN_STATUS``.
``R0`` must not lie within the jitter band of a rising transition, where
a chance vote at ``R0`` decides between that transition and the one a
clock period later.

GATE. As described in Read gate step.

RD_DQ. MRWs of the RDQCAL_LO, RDQCAL_HI and RDQCAL_INV entries, then the
search over the read DQ delays with RDQ_CAL commands, and the centres
written. The expected data is the calibration pattern of the gate step.

RD_2D. The same MRWs, then the 2D search over receiver Vref and read DQ
delay with RDQ_CAL commands.

WR_DQ. The search over the write DQ delays with FIFO passes, and the centres
written.

WR_2D. The 2D search over write Vref and write DQ delay with FIFO passes.

OSC. An OSC_START command, ``OSC_RUNTIME`` idle cycles, an MRR with the
OSC_LSB entry's address and an MRR with the OSC_MSB entry's address. The
count is ``{MSB[6:0], LSB[7:0]}`` (bits 7:0 of each response beat), and the
OSC_BASE word is written with ``{1, count}``.

Closing pass. When OSC is enabled, after the last channel, the pass runs in
two parts. First every channel in ascending order gets a fine gate
re-centre (a left and right fine scan of the gate around its trained value,
``c_k1 = c_k2 =`` the gate word, with ``S = 2T``) and is then handed to gate
tracking (see Gate tracking). Then the oscillators of all channels are
measured together, and each channel's correction (see Drift tracking) is
applied as a training write, and its count becomes the new OSC_BASE. The
drift that the last channels' re-centres take is thus followed on the first
channels by gate tracking, and every channel's write DQ correction is at
most about ``OSC_RUNTIME`` plus a few hundred cycles old when the job ends.

* The re-centre first sends MRWs of the RDQCAL_LO, RDQCAL_HI and
  RDQCAL_INV entries, as the gate step does, because a restore or a job
  without the read steps has not set the calibration pattern. Every lane
  takes part and is found, its fine probes are word writes per lane, and
  every lane's centre is written, lane 0 first.
* The measurement issues OSC_START to every channel in ascending order,
  each OSC_START offered in the third cycle after the one before it was
  taken, then waits ``OSC_RUNTIME`` idle cycles after the last one was
  taken. Then for every channel in ascending order it reads the OSC_BASE
  word that the OSC step wrote (``b``), the channel's WR_DQ words and each
  lane's WR_OFS word (``a[l]``, signed), issues an MRR of the OSC_LSB entry
  and an MRR of the OSC_MSB entry, and applies the correction lane by lane
  in ascending lane order. When the count is not rejected and
  ``desired - a[l]`` is not 0, the eight WR_DQ words of lane ``l`` are
  written, in unit order, with their delay moved by ``desired - a[l]`` taps
  (not limited to 4), saturating at ``{0, 0}`` and ``{255, T - 1}``. Then,
  when ``a[l]`` is not 0, the lane's WR_OFS word is written with 0, also
  after a rejected count. After the last lane the OSC_BASE word is written
  with ``{1, n}``, also after a rejected count. A count rejected by the
  closing pass sets no ``IRQ_STATUS`` bit. Words, offsets and baseline thus
  agree again: a restore's bulk-loaded WR_DQ words already hold the offset
  that tracking applied before the set point was left, and that part of
  ``E(n) - E(b)`` is not applied a second time.
* For the step limit, the re-centre of each channel, the OSC_START commands
  with their wait, and the read and correction of each channel each count
  as one OSC step, timed from its own first cycle. A limit reached in cycle
  ``t`` of the OSC_START commands and their wait reports channel
  ``min(n, NUM_CH - 1)``, where ``n`` is the number of OSC_START commands
  of the pass taken before cycle ``t - 1``. A limit during the wait thus
  reports channel ``NUM_CH - 1``. A training job then loads that channel's
  defaults only (see DFI handshake), and the other channels keep their
  words, with any gate steps applied during the job.
* The closing pass on restore (see DFI handshake) is this pass unchanged,
  after the restore MRWs of every channel and their ``SETTLE`` wait, with the
  bulk-loaded words as the gate words and ``b``. Its range is the same
  (``S = 2T``).
* The split point of the re-centre is the gate word, so a window that has
  drifted by more than half its width (the gate word outside it) is found
  on one side only, and its centre comes out half the window width from the
  gate word instead of at its true place.
* The range is two UI because a gate window can be up to 2T wide. With
  ``S = T`` the far edge of such a window leaves the scan as soon as the
  gate has drifted at all, and the re-centre then keeps only part of the
  drift.

FIFO data
~~~~~~~~~

The data of a FIFO_WR comes from one generator per DQ, selected by
``SCAN_CFG.PATTERN``. Every generator is seeded at the start of every probe,
so every probe writes the same sequence. Pass ``k`` of a probe writes
transfers ``16k`` to ``16k + 15`` of the sequence, beat 0 holding the first
eight.

=========== =========================================================================
Pattern     Transfer bits of DQ ``d`` (``d`` = 0 to 8L-1 in the channel)
=========== =========================================================================
PRBS7       ``b = s[6] ^ s[5]``, then ``s = {s[5:0], b}``; seed ``7'h7F ^ (d << 2)``
PRBS15      ``b = s[14] ^ s[13]``, then ``s = {s[13:0], b}``; seed ``15'h7FFF ^ (d << 4)``
AGGRESSOR   every DQ of lane ``l`` carries the PRBS7 bits of DQ ``8l``, and in pass
            ``k`` DQ bit ``k % 8`` of every lane carries their inverse
=========== =========================================================================

The seed is truncated to the generator's width. A FIFO_RD returns the 16
transfers of the FIFO_WR before it on that channel, and a bit passes the
pass when all 16 read transfers equal the written ones.

Read gate step
~~~~~~~~~~~~~~

For each channel:

1. The gate word of every lane is read as its default.
2. MRWs with the RDQCAL_LO, RDQCAL_HI and RDQCAL_INV entries' addresses and
   opcodes, in that order.
3. The eye search over the gate words with ``R0 = GATE_START``,
   ``S = T`` (one UI), ``N = GATE_POINTS`` and ``F = MIN_RUN``. The probe
   command is GATE_PROBE. Every coarse probe is one channel-wide write of
   the gate kind, and every fine probe is one word write per lane of the
   mask, in ascending lane order, even when its lanes sit at one position.
4. Every found lane's gate word is written with its centre, lane 0 first.
   A lane not found is written with its default, and ``TRAIN_STATUS`` bit 2
   is set.

The expected data of DQ ``dq`` in transfer ``i`` (0 to 15) is
``pattern[i] ^ inv[dq % 8]``, where ``pattern`` is
``{RDQCAL_HI.opcode, RDQCAL_LO.opcode}`` and ``inv`` is RDQCAL_INV's opcode.
A lane passes a GATE_PROBE command when all 16 transfers of its 8 DQ match.

Trim-write order
~~~~~~~~~~~~~~~~

The testbench checks the sequence of training trim writes. A channel-wide
write sets the kind in every lane of the channel, and a word write sets one
word. Writes happen only while a training or restore job runs, and each lands in the
active bank in the cycle after it is issued.

Safe state
----------

A lockstep mismatch or an uncorrectable word read from any store makes the
block, within 64 cycles of the first differing engine output or the failing
decode:

1. block every training write and drift step and stop the training engines;
2. load the active set point's default words into every active word of
   every channel in one cycle, using the kind's reset value for a default
   word that is itself uncorrectable;
3. latch the fault, with its cause and location in ``FAULT_INFO``, and raise
   ``fault`` and ``IRQ_STATUS.FAULT``;
4. clear ``SP_VALID`` of the active set point and of every set point that
   was active during the previous 8 cycles;
5. for an uncorrectable shadow or default-table word, overwrite the word
   with the encoded reset value of its kind (also while ``CTRL.LOCK`` is set)
   and clear ``SP_VALID`` of the set point that owns a failing shadow word, so
   a clear and a retrain can recover without a reset.

The block then holds: no training, tracking or window request. Every
handshake while the fault is latched loads the target's defaults and
completes.

Fault clear. A write of 1 to ``COMMAND.FAULT_CLEAR`` acts in cycle ``w``,
the cycle in which the write completes (``apb_pready`` high), and does
nothing while the fault is not latched. While it is latched and the two
lockstep copies of the owed responses (see Owed responses) agree in cycle
``w``, the fault is cleared in cycle ``w``. ``fault`` and ``STATUS.FAULT``
are low and ``FAULT_INFO`` is zero from cycle ``w + 1``, and both engines
start from reset. A clear never needs a block reset.

When the two copies disagree in cycle ``w``, the block brings them back to
one state before it clears the fault. An upset of a copy's counts, drain,
response flags or FIFO_WR state leaves the copies apart until then, while an
upset of a register that the abort rewrites every cycle (listed in *Response
filter*, section Limits) is gone by the time software clears. The steps are:

1. Every channel drains from cycle ``w`` as after a give-up, with ``w`` as
   the first cycle ``e`` of Owed responses, so both copies forget their
   owed and stale counts. No ``TRAIN_STATUS`` bit is set.
2. Both copies are reset in cycle ``r``, the first cycle in which
   ``cmd_req_valid`` is low and copy A, the copy that drives the port, has
   had no channel draining, no stale response and no FIFO_WR waiting for
   its second beat in this cycle and the two before. Copy B takes the reset
   two cycles later on its delayed inputs. Every count, drain and open
   FIFO_WR is then empty in both copies. With ``d = e + SL`` the last
   draining cycle and no later traffic, ``r = d + 3``.
3. The fault is cleared in cycle ``r + 5``, so ``fault`` falls in cycle
   ``r + 6``.

Only copy A decides ``r``, so an upset of copy B (an open FIFO_WR or a
stale count that copy A does not have) cannot hold the reset back. Copy A's
own state is not abandoned at ``w``, because a FIFO_WR it holds open is a
real burst on the port and must be finished. The drain ends within the
bound of Owed responses, and a stale response of a command taken after it
is given up within ``SL`` cycles. A FIFO_WR waiting for its second beat, and
any other offer on the port, ends only when the port takes the offer,
because an offer is never withdrawn. For a port that takes every offer in
the end, ``r`` therefore always comes. A beat in cycle ``r`` does not delay
the reset, because copy A owes nothing then and such a beat is dropped
either way.

Until then the fault stays latched. ``fault``, ``STATUS.FAULT`` and
``FAULT_INFO`` keep their values, the engines stay stopped, APB accesses
complete as usual, and every beat in the drain sets ``IRQ_STATUS.RSP_ERR``.
A handshake in this time is one under a latched fault, whose recovery
commands wait while their channel drains. Further ``FAULT_CLEAR`` writes in
this time are ignored. A cause present in the cycle the fault is cleared
(``w`` or ``r + 5``) latches it again with that cause, and a cause between
``w`` and ``r + 5`` changes nothing but the shadow repair. Training resumes
with the first handshake that starts after ``fault`` has fallen.

Ordering
--------

Where two requests meet on one address or resource, the outcome is:

============================================= ==========================================================
Requests that meet                            Outcome
============================================= ==========================================================
APB write and hardware update of one register The hardware update wins for the bits it changes (counters,
                                              status, SP_VALID, FAULT_INFO).
W1C and a hardware set of one bit, same cycle The bit ends set.
Hardware clear and set of SP_VALID, same      The clear wins.
cycle
Shadow bank clients, same cycle               Served highest first: init sweep, word repair, bulk
                                              load, mirror write, scrub, APB. A bank serves one
                                              client a cycle. An APB access waits at most one bulk
                                              load with the repairs of the words it reads, the
                                              write-back of a scrub step in progress, one further
                                              scrub step with its repair, the repairs pending when
                                              it arrived and ``21 * L + 4`` mirror writes.
Scrub write-back cycle and any other shadow   The scrub keeps every bank in the cycle after its
client                                        read, and every other client waits that cycle. A
                                              scrub step starts only in a cycle in which no repair
                                              can arrive in the next one.
Mirror or APB write and the scrub of the same The write is served before the scrub's read or after
word                                          its write-back, never between, and its value is kept.
                                              A write before the read is itself scrubbed.
APB table write or engine MR read and the     The table scrub step waits one cycle, and the write's
table scrub                                   value is kept.
Write-back of an APB table read and another   The other write is kept and counted. The write-back is
write of the word                             dropped for a write in A1, and in A1 + 1 it ranks below
                                              every write but the table scrub's.
Delta and a poisoned word of its lane         The delta is dropped for the whole lane.
Training write or correction and a poisoned   The word is not written.
word
Shadow write by APB and a bulk load of the    Refused with PSLVERR while the handshake of that set
same set point                                point runs; otherwise the order is free.
Mirror writes and a bulk load or set-point    Every pending mirror write is drained first.
change
``dfi_init_start`` and an open window         The window ends after the current one-cycle lane
                                              operation; the pending rest is dropped.
FAULT_CLEAR and a new fault in the cycle the  The fault stays latched with the new cause.
clear acts (see Safe state)
Training write and a single-bit correction    The training write wins. A correction never changes
of one active word, same cycle                a decoded value.
Job end and a drain time-out, same cycle      ``TRAIN_STATUS`` takes the job's fields, and then the
                                              drain time-out sets ``timeout`` and its channel.
Default load and any other active-bank write  The default load wins.
``dfi_init_start`` during the init sweep      Acted on when the sweep ends.
MR table or config write during a job         Order free: the job sees the old or the new value.
============================================= ==========================================================
