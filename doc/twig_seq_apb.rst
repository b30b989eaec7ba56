======================================================
twig_seq_apb: AMBA APB4 register front end of twig-seq
======================================================

:Version: 2.0

.. contents::
   :local:
   :depth: 2

Overview
========

twig_seq_apb is a second top level of twig-seq. It instances twig_seq
unchanged (doc/spec.rst) and puts an AMBA APB4 completer in front of the
core's command and result streams, so a CPU on the SoC's peripheral bus
writes command words into a register and reads result words from another.
A command FIFO and a result FIFO decouple the bus from the core; the core's
x/y streams, lin tap and lin_rec outputs stay flat ports of the wrapper.

The bus follows the AMBA APB protocol specification, issue of APB4 (PSTRB,
PPROT). The wrapper runs on the core's single clock: ``PCLK`` is ``clk`` and
``PRESETn`` is ``rst_n`` (synchronous, active low, already synchronized by
the SoC). A host on another clock reaches it through the SoC's own APB
bridge; the wrapper has no clock-domain crossing.

Block diagram
=============

::

              +-----------------------------------------------------------------------+
              |               cmd_q (fifo_if)                                         |
   psel ----->|  apb_regs ==producer==> sync_fifo ==consumer==> cmd_valid/ready/data  |
   penable -->|                         u_cmd_fifo                       |            |
   pwrite --->|  APB4                   CMD_DEPTH x 32                   v            |
   paddr ---->|  completer,                                         twig_seq          |--> x_valid, x_data
   pwdata --->|  register                                           u_core            |<-- x_ready
   pstrb ---->|  file,                  res_q (fifo_if)                  |            |<-- y_valid, y_data
   pprot ---->|  interrupt <==consumer== sync_fifo <==producer== res_valid/ready/data |--> y_ready
   pready <---|  merge                  u_res_fifo                       |            |<-- lin_valid, lin_u, lin_y
   prdata <---|                         RES_DEPTH x 32                   |            |--> lin_rec_*
   pslverr <--|      ^                                                   |            |--> lin_alarm, busy, fail
   irq <------|      +------------ busy, fail, lin_alarm, irq (core) ----+            |
              +-----------------------------------------------------------------------+

``pprot`` enters apb_regs and is ignored. The core's x/y, lin and status
ports are wired straight to the wrapper's ports; ``busy``, ``fail`` and
``lin_alarm`` also go to apb_regs, with the core's ``irq``.

=============  ===========================  ==============================================
unit           file                         role
=============  ===========================  ==============================================
twig_seq_apb   ``rtl/apb/twig_seq_apb.sv``  top level: flat ports, parameter checks
apb_regs       ``rtl/apb/apb_regs.sv``      APB4 completer, register file, interrupt merge
sync_fifo      ``rtl/apb/sync_fifo.sv``     synchronous FIFO of flops, used twice
fifo_if        ``rtl/apb/fifo_if.sv``       a FIFO's push and pop sides with its level
twig_seq       ``rtl/twig_seq.sv``          the core, unchanged
=============  ===========================  ==============================================

``rtl/twig_seq_apb.f`` lists the wrapper's files after the core's.

``fifo_if`` has three modports: ``fifo`` (the FIFO itself), ``producer``
(drives ``push_valid``, ``push_data``; sees ``push_ready`` and ``level``) and
``consumer`` (drives ``pop_ready``; sees ``pop_valid``, ``pop_data`` and
``level``). apb_regs is the producer of ``cmd_q`` and the consumer of
``res_q``; the core's flat ``cmd_*`` and ``res_*`` ports are wired to the
other side at the top level. Both sides are valid/ready streams: valid never
waits for ready, and data holds while valid is high and ready is low.

sync_fifo
---------

``DEPTH`` entries of ``WIDTH`` flops, a write pointer, a read pointer and an
occupancy count ``level`` (0..DEPTH), all registered. ``push_ready`` is
``level < DEPTH`` and ``pop_valid`` is ``level > 0``; both depend on the
FIFO's registers only, never on the other side in the same cycle, so a full
FIFO takes no word in a cycle it gives one. ``pop_data`` is the oldest word
(the storage entry at the read pointer). A push and a pop at one edge leave
``level`` unchanged. Words leave in the order they entered, none lost, none
duplicated. Reset empties the FIFO (pointers and level 0); the storage is not
reset, as no entry is read before it is written.

Parameters
==========

The top level checks each of its own parameters at elaboration; a value
outside its range stops elaboration with an error. The core's parameters
are passed through unchanged and checked by twig_seq (doc/spec.rst,
"Parameters").

===============  =======  ===========  =============================================
parameter        default  range        meaning
===============  =======  ===========  =============================================
``CMD_DEPTH``    8        2..64        command FIFO entries
``RES_DEPTH``    16       2..64        result FIFO entries
``X_W``          2        as twig_seq  passed to the core
``Y_W``          2        as twig_seq  passed to the core
``NODES``        32       as twig_seq  passed to the core
``W_W``          4        as twig_seq  passed to the core
``M``            4        as twig_seq  passed to the core
``L``            2        as twig_seq  passed to the core
``K_MAX``        4        as twig_seq  passed to the core
``TIMEOUT_CYC``  256      as twig_seq  passed to the core
``LABEL_W``      5        as twig_seq  passed to the core
``RUN_W``        8        as twig_seq  passed to the core
===============  =======  ===========  =============================================

Register fields are sized for the largest value of each range (levels and
depths in 8 bits), so the map is the same for every parameter set.

Ports
=====

APB signal names are those of the AMBA APB protocol specification in lower
case.

=====================  ===  ==========  ==============================================
port                   dir  width       meaning
=====================  ===  ==========  ==============================================
``clk``                in   1           clock (``PCLK``)
``rst_n``              in   1           synchronous reset, active low (``PRESETn``)
``psel``               in   1           the completer is selected
``penable``            in   1           second and later cycles of a transfer
``pwrite``             in   1           1 write, 0 read
``paddr``              in   12          byte address within the 4 KiB window
``pwdata``             in   32          write data
``pstrb``              in   4           write byte strobes; ignored on reads
``pprot``              in   3           protection type; ignored
``pready``             out  1           always 1: no wait states
``prdata``             out  32          read data, registered
``pslverr``            out  1           error response, registered
``x_valid``            out  1           as twig_seq
``x_ready``            in   1           as twig_seq
``x_data``             out  X_W         as twig_seq
``y_valid``            in   1           as twig_seq
``y_ready``            out  1           as twig_seq
``y_data``             in   Y_W         as twig_seq
``lin_valid``          in   1           as twig_seq
``lin_u``              in   L           as twig_seq
``lin_y``              in   M           as twig_seq
``lin_rec_valid``      out  1           as twig_seq
``lin_rec_u``          out  L           as twig_seq
``lin_rec_checked``    out  1           as twig_seq
``lin_rec_mismatch``   out  1           as twig_seq
``lin_alarm``          out  1           as twig_seq
``busy``               out  1           as twig_seq
``fail``               out  1           as twig_seq
``irq``                out  1           interrupt, registered, level, active high
=====================  ===  ==========  ==============================================

``prdata``, ``pslverr`` and ``irq`` are driven straight from registers;
``pready`` is the constant 1; the core's outputs are registered as in
doc/spec.rst. No path runs combinationally from an input port to an output
port. The core's own ``irq`` is not a port of the wrapper: it is one source
of the wrapper's ``irq`` (see "Interrupt") and readable in CORE_STATUS.

Transfers
=========

Every transfer takes exactly two cycles, as ``pready`` is always 1:

* the **setup cycle**: ``psel`` = 1, ``penable`` = 0. At the edge that ends
  it (the *setup edge*) the completer samples ``paddr``, ``pwrite``,
  ``pstrb`` and ``pwdata``, decides the response and the action from them
  and from the register and FIFO state of the setup cycle, and loads
  ``prdata`` and ``pslverr``;
* the **access cycle**: ``psel`` = 1, ``penable`` = 1. ``prdata`` and
  ``pslverr`` hold the response. The transfer completes at the edge that
  ends it (the *completion edge*), and the action (push, pop, register
  write, count) takes place at that edge.

``prdata`` and ``pslverr`` are registers: in the cycle after a setup cycle
(the access cycle, with a requester that keeps the protocol) they hold that
transfer's response, and in every other cycle they are 0. A read returns the
register as it was in the setup cycle, so it sees every transfer completed
before it, back to back included. Written values take effect at the
completion edge and are visible from the next cycle. The data written is the
``pwdata`` sampled at the setup edge (the protocol holds it stable through
the access cycle).

An access cycle whose previous cycle was not a setup cycle (a protocol
violation, or a transfer cut by reset) has no effect and its
``prdata`` and ``pslverr`` are 0; a setup cycle not followed by an access
cycle has no effect either.

``pprot`` is ignored: every privilege, security and instruction/data
combination reaches the same registers with the same result. ``pstrb`` is
ignored on reads. On writes it is used as stated per register below.

Register map
============

All registers are 32 bits, at word-aligned offsets in a 4 KiB window. Bits
not listed read 0 and ignore writes.

==========  ===============  =========  ============  ======================================
offset      register         access     reset         content
==========  ===============  =========  ============  ======================================
``0x000``   ID               RO         0x5453_0200   block id and spec version
``0x004``   PARAMS0          RO         0x0420_0202   core parameters (defaults shown)
``0x008``   PARAMS1          RO         0x0504_0204   core parameters
``0x00C``   PARAMS2          RO         0x0008_0100   core parameters
``0x010``   PARAMS3          RO         0x0000_1008   FIFO depths
``0x020``   CMD              WO         --            a write pushes one command word
``0x024``   RES              RO, pop    --            a read pops one result word
``0x028``   FIFO_STATUS      RO         0x0100_0100   FIFO levels and flags
``0x02C``   ERR_COUNT        RO         0x0000_0000   overflow and underflow counts
``0x030``   CORE_STATUS      RO         0x0000_0000   the core's status outputs
``0x034``   IRQ_STATUS       RO / W1C   0x0000_0002   interrupt sources, raw
``0x038``   IRQ_MASK         RW         0x0000_0000   interrupt enables
``0x03C``   RES_THRESH       RW         0x0000_0001   result level threshold
==========  ===============  =========  ============  ======================================

Every other offset, including ``0x014`` to ``0x01C``, ``0x040`` to ``0xFFC``
and any ``paddr`` with ``paddr[1:0]`` not 0, is unmapped. Reset values are
those of the default parameters where a register shows parameters, and of the
state after reset otherwise (FIFO_STATUS: both FIFOs empty; IRQ_STATUS: the
command FIFO has room).

Fields
------

ID::

   31                16 15       8 7        0
  +--------------------+----------+----------+
  |  BLOCK_ID 0x5453   | MAJOR 2  | MINOR 0  |
  +--------------------+----------+----------+

``BLOCK_ID`` is ASCII "TS". ``MAJOR``.``MINOR`` is the version of the
specification the block implements: 2.0.

PARAMS0 to PARAMS3 (values of the elaborated block)::

             31      24 23      16 15       8 7        0
  PARAMS0   |   W_W    |  NODES   |   Y_W    |   X_W    |
  PARAMS1   | LABEL_W  |  K_MAX   |    L     |    M     |
  PARAMS2   |    0     |  RUN_W   |      TIMEOUT_CYC    |
  PARAMS3   |    0     |    0     |RES_DEPTH |CMD_DEPTH |

CMD (write only): a write with ``pstrb`` = 1111 and the command FIFO not full
in the setup cycle pushes ``pwdata`` into the command FIFO at the completion
edge. The core takes words from the FIFO in order, at its own pace
(doc/spec.rst, "Command flow"); what each word does is the core's business.

RES (read only, read pops): a read with the result FIFO not empty in the
setup cycle returns the oldest result word and pops it at the completion
edge (see "RES read").

FIFO_STATUS (values of the setup cycle)::

   31   27 26 25 24 23      16 15   11 10  9  8 7        0
  +-------+--+--+--+----------+-------+--+--+--+----------+
  |   0   |RU|RF|RE|RES_LEVEL |   0   |CO|CF|CE|CMD_LEVEL |
  +-------+--+--+--+----------+-------+--+--+--+----------+

=============  =====  ===========================================================
field          bits   meaning
=============  =====  ===========================================================
CMD_LEVEL      7:0    words in the command FIFO, 0..CMD_DEPTH
CE             8      command FIFO empty (CMD_LEVEL = 0)
CF             9      command FIFO full (CMD_LEVEL = CMD_DEPTH)
CO             10     sticky command overflow: IRQ_STATUS.CMD_OVF, read here too
RES_LEVEL      23:16  words in the result FIFO, 0..RES_DEPTH
RE             24     result FIFO empty (RES_LEVEL = 0)
RF             25     result FIFO full (RES_LEVEL = RES_DEPTH)
RU             26     sticky result underflow: IRQ_STATUS.RES_UNF, read here too
=============  =====  ===========================================================

CO and RU are cleared through IRQ_STATUS only.

ERR_COUNT::

   31                16 15                 0
  +--------------------+--------------------+
  |     UNF_COUNT      |     OVF_COUNT      |
  +--------------------+--------------------+

``OVF_COUNT`` counts CMD writes dropped because the command FIFO was full,
``UNF_COUNT`` RES reads of an empty result FIFO. Each adds one at the
completion edge of its transfer, saturates at 0xFFFF and is cleared by reset
only: the host takes differences.

CORE_STATUS (the core's outputs in the setup cycle)::

   31                      4  3  2  1  0
  +-------------------------+--+--+--+--+
  |            0            |IQ|LA|FL|BY|
  +-------------------------+--+--+--+--+

``BY`` is ``busy``, ``FL`` ``fail``, ``LA`` ``lin_alarm`` and ``IQ`` the
core's ``irq``. They follow the core (doc/spec.rst): ``fail``, ``lin_alarm``
and the core's ``irq`` are cleared by the core's own commands (CLEAR_FAIL,
SET_LIN, IRQ_CLEAR), not by a bus write.

IRQ_STATUS, IRQ_MASK::

   31                   5  4  3  2  1  0
  +----------------------+--+--+--+--+--+
  |          0           |CI|UN|OV|CR|RT|
  +----------------------+--+--+--+--+--+

===  ========  ======  ===========================================  ====================
bit  name      kind    IRQ_STATUS reads 1 when                       cleared by
===  ========  ======  ===========================================  ====================
0    RES_THR   level   RES_LEVEL >= RES_THRESH                      reading RES below it
1    CMD_ROOM  level   CMD_LEVEL < CMD_DEPTH                        filling the FIFO
2    CMD_OVF   sticky  a CMD write was dropped on a full FIFO       W1C
3    RES_UNF   sticky  a RES read found the FIFO empty              W1C
4    CORE_IRQ  level   the core's ``irq`` is high                   the core's command
===  ========  ======  ===========================================  ====================

IRQ_STATUS shows the raw sources, masked or not. A write with ``pstrb[0]`` =
1 clears CMD_OVF where ``pwdata[2]`` = 1 and RES_UNF where ``pwdata[3]`` = 1,
at the completion edge; 1s written to the level bits do nothing (no error),
a level bit follows its condition. A write with ``pstrb[0]`` = 0 changes
nothing and completes without error.

IRQ_MASK: bit i = 1 lets IRQ_STATUS bit i raise ``irq``. A write with
``pstrb[0]`` = 1 loads ``pwdata[4:0]``; with ``pstrb[0]`` = 0 it changes
nothing, without error. Reset masks every source.

RES_THRESH::

   31                      8 7         0
  +-------------------------+-----------+
  |            0            | THRESHOLD |
  +-------------------------+-----------+

``THRESHOLD``, 1..RES_DEPTH, reset 1 (RES_THR means "a result is waiting").
A write with ``pstrb[0]`` = 1 and ``pwdata[7:0]`` in 1..RES_DEPTH loads it; a
value outside that range completes with PSLVERR and changes nothing. A write
with ``pstrb[0]`` = 0 changes nothing and completes without error.

Error responses
===============

A transfer completes with ``pslverr`` = 1 in its access cycle, and has no
effect but the one listed, in these cases. The checks are made in this order
and the first that fails decides:

====  ====================================================  ======  ===========================================
step  case                                                  prdata  effect
====  ====================================================  ======  ===========================================
1     unmapped address (see "Register map"), read or write  0       none
2     write to a read-only register: ID, PARAMS0..3, RES,   --      none (a RES write pops nothing)
      FIFO_STATUS, ERR_COUNT, CORE_STATUS
2     read of CMD (write only)                              0       none
3     CMD write with ``pstrb`` other than 1111              --      none; not counted as an overflow
4     CMD write, command FIFO full in the setup cycle       --      word dropped; CMD_OVF set, OVF_COUNT + 1
4     RES read, result FIFO empty in the setup cycle        0       RES_UNF set, UNF_COUNT + 1
4     RES_THRESH write with ``pstrb[0]`` = 1 and            --      none
      ``pwdata[7:0]`` outside 1..RES_DEPTH
====  ====================================================  ======  ===========================================

``prdata`` is 0 in the access cycle of every write and of every read that
errs. Every other transfer completes with ``pslverr`` = 0. There is no wait
state: ``pready`` is 1 in every cycle, also in reset.

The full and empty decisions use the setup cycle. Between the setup edge and
the completion edge the command FIFO can only lose words (the core takes
them) and the result FIFO can only gain words (the core adds them), since
only the bus pushes the one and pops the other, one transfer at a time. So an
accepted CMD write always finds room at its completion edge and an accepted
RES read always finds its word there; a write refused as full stays refused
even if the core takes a word in the access cycle.

RES read
========

A RES read whose setup cycle s finds the result FIFO not empty:

* at the end of cycle s, ``prdata`` loads the oldest word of the FIFO;
* in cycle s+1 (access) ``prdata`` holds that word, ``pslverr`` = 0;
* at the end of cycle s+1 (completion edge) the word is popped;
* in cycle s+2 ``prdata`` is 0, RES_LEVEL is one less (one more again if the
  core pushed a word at the same edge) and the next word, if any, is the
  oldest.

If the FIFO was full in cycle s+1, the core's ``res_ready`` is low in that
cycle and high again from s+2. Back-to-back reads take one word every two
cycles. A full result FIFO back-pressures the core; nothing is lost, the
core keeps its words by its own rules (its walker waits, lin_chk counts later
mismatches, doc/spec.rst "res_tx" and "lin_chk").

A CMD write whose setup cycle s finds the command FIFO not full pushes its
word at the end of s+1; the core can take it in cycle s+2 at the earliest
(``cmd_valid`` high in s+2 when the FIFO was empty).

Interrupt
=========

::

   IRQ_STATUS[4:0] --+
                     AND --> OR --> [flop] --> irq
   IRQ_MASK[4:0]  ---+

``irq`` in cycle c+1 is the OR over bits i of IRQ_STATUS[i] AND IRQ_MASK[i]
in cycle c: one flop after the sources, level, active high, 0 in reset and
from reset until a source is unmasked. The core's ``irq`` (itself the OR of
the core's sticky status under the core's mask, set by its IRQ_MASK command
and cleared by its write-one-to-clear IRQ_CLEAR command, doc/spec.rst
"irq_ctl") enters as bit 4, so one line serves both; the interrupt handler
reads IRQ_STATUS and, when CORE_IRQ is set, the core's interrupt status
through the command stream (READ).

Latencies from the cause: a CMD_OVF or RES_UNF set at the completion edge of
cycle a shows in IRQ_STATUS from cycle a+1 and on ``irq`` from a+2; a level
source or the core's ``irq`` true from cycle c shows on ``irq`` from c+1, and
``irq`` falls one cycle after the last unmasked source falls.

Write-one-to-clear at the same edge as a new event: set wins, the bit stays
1 (next = (bit AND NOT clear) OR set). For the wrapper's sticky sources the
case cannot arise: the event and the clear are both bus transfers, and two
completion edges are at least two cycles apart. The level sources cannot be
cleared by a write at all.

Reset
=====

A reset edge (``rst_n`` low at a rising edge of ``clk``) empties both FIFOs
(levels 0, pointers 0), clears CMD_OVF, RES_UNF, OVF_COUNT and UNF_COUNT,
loads IRQ_MASK 0 and RES_THRESH 1, clears ``irq``, ``prdata`` and
``pslverr`` and forgets any transfer in progress. The FIFO storage is not
reset. The core is reset by the same ``rst_n`` (doc/spec.rst, "Ports").
Command words in the command FIFO at a reset are lost, as are results not
yet read. After reset IRQ_STATUS reads 0x0000_0002 (only CMD_ROOM) and
FIFO_STATUS 0x0100_0100 (both FIFOs empty).

Timing
======

Cycle n is the clock period ending in the n-th rising edge, as in
doc/spec.rst. W, R are data words; D is CMD_DEPTH.

Write to CMD, FIFO not full, the core idle::

  cycle        |  0  |  1  |  2  |  3  |  4  |
  psel         |_____/‾‾‾‾‾‾‾‾‾‾‾\___________|
  penable      |___________/‾‾‾‾‾\___________|
  pwrite       |     |  1  |  1  |           |
  paddr        |     |0x020|0x020|           |
  pwdata       |     |  W  |  W  |           |
  pstrb        |     |1111 |1111 |           |
  pready       |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  pslverr      |_____________________________|
  CMD_LEVEL    |  0  |  0  |  0  |  1  |  0  |     W pushed at the end of 2
  cmd_valid    |_________________/‾‾‾‾‾\_____|     core takes W in 3 (cmd_ready high)

Read of RES, FIFO holding R and more::

  cycle        |  0  |  1  |  2  |  3  |
  psel         |_____/‾‾‾‾‾‾‾‾‾‾‾\_____|
  penable      |___________/‾‾‾‾‾\_____|
  pwrite       |     |  0  |  0  |     |
  paddr        |     |0x024|0x024|     |
  prdata       |  0  |  0  |  R  |  0  |     R: the oldest word in cycle 1
  pslverr      |_______________________|
  RES_LEVEL    |  n  |  n  |  n  | n-1 |     R popped at the end of 2 (no core push)

Write to CMD with the FIFO full, the core not taking words::

  cycle        |  0  |  1  |  2  |  3  |  4  |
  psel         |_____/‾‾‾‾‾‾‾‾‾‾‾\___________|
  penable      |___________/‾‾‾‾‾\___________|
  pwrite       |     |  1  |  1  |           |
  paddr        |     |0x020|0x020|           |
  pslverr      |___________/‾‾‾‾‾\___________|
  CMD_LEVEL    |  D  |  D  |  D  |  D  |  D  |     word dropped
  OVF_COUNT    |  c  |  c  |  c  | c+1 | c+1 |
  CMD_OVF      |_________________/‾‾‾‾‾‾‾‾‾‾‾|     IRQ_STATUS[2], FIFO_STATUS[10]
  irq          |_______________________/‾‾‾‾‾|     with IRQ_MASK[2] = 1

Read of RES with the FIFO empty::

  cycle        |  0  |  1  |  2  |  3  |  4  |
  psel         |_____/‾‾‾‾‾‾‾‾‾‾‾\___________|
  penable      |___________/‾‾‾‾‾\___________|
  pwrite       |     |  0  |  0  |           |
  paddr        |     |0x024|0x024|           |
  prdata       |  0  |  0  |  0  |  0  |  0  |
  pslverr      |___________/‾‾‾‾‾\___________|
  UNF_COUNT    |  c  |  c  |  c  | c+1 | c+1 |
  RES_UNF      |_________________/‾‾‾‾‾‾‾‾‾‾‾|     IRQ_STATUS[3], FIFO_STATUS[26]
  irq          |_______________________/‾‾‾‾‾|     with IRQ_MASK[3] = 1

Back to back: a CMD write, then a read of FIFO_STATUS that sees it::

  cycle        |  1  |  2  |  3  |  4  |  5  |
  psel         |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____|
  penable      |_____/‾‾‾‾‾\_____/‾‾‾‾‾\_____|
  pwrite       |  1  |  1  |  0  |  0  |     |
  paddr        |0x020|0x020|0x028|0x028|     |
  CMD_LEVEL    |  n  |  n  | n+1 | n+1 |     |     (the core not taking words)
  prdata       |  0  |  0  |  0  |  F  |  0  |     F.CMD_LEVEL = n+1, sampled in cycle 3

Write-one-to-clear of CMD_OVF, the source masked in::

  cycle        |  1  |  2  |  3  |  4  |
  psel         |‾‾‾‾‾‾‾‾‾‾‾\___________|
  penable      |_____/‾‾‾‾‾\___________|
  paddr        |0x034|0x034|           |
  pwdata       |0x004|0x004|           |
  CMD_OVF      |‾‾‾‾‾‾‾‾‾‾‾\___________|     cleared at the end of 2
  irq          |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____|     falls in 4 (no other unmasked source)

Invariants
==========

Properties of the design that a bound checker and the proofs can state
directly:

* ``pready`` is 1 in every cycle; ``prdata`` and ``pslverr`` are 0 in every
  cycle that does not follow a setup cycle;
* every completed transfer has exactly one action or none, as listed; at most
  one push into the command FIFO and one pop from the result FIFO per
  transfer, each at its completion edge;
* apb_regs raises ``push_valid`` of ``cmd_q`` only with ``push_ready`` high
  and ``pop_ready`` of ``res_q`` only with ``pop_valid`` high (a one-cycle
  strobe each);
* each FIFO: ``level`` = pushes - pops since reset, 0 <= ``level`` <=
  DEPTH, words out in the order in, none lost, none duplicated,
  ``push_ready`` = (``level`` < DEPTH), ``pop_valid`` = (``level`` > 0);
* the word the core takes from ``cmd_q`` is the ``pwdata`` of an accepted
  CMD write, in bus order; the ``prdata`` of an accepted RES read is the
  core's ``res_data`` word of the same rank, in order;
* OVF_COUNT and UNF_COUNT change only at the completion edge of a CMD write
  refused as full or a RES read refused as empty, by one, and saturate;
* CMD_OVF and RES_UNF rise only with their count's event and fall only at a
  W1C completion edge;
* ``irq`` equals, one cycle late, the OR of IRQ_STATUS AND IRQ_MASK.
