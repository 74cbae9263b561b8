Cornettin-MBIST interface specification
=======================================

Cornettin-MBIST owns the 176 SRAM arrays of a 1 MiB, 16-way, 8-bank device
cache. It presents them to the cache controller as eight bank ports, and it
tests and repairs them. At power-on it loads the repair held in eFuses, runs
March C- over every array when the ``bist_on_reset`` strap is set, analyses the
fails against four spare rows and one spare I/O per array, loads the repair
into the arrays' collars through a serial chain and then raises ``func_ready``.
Later tests, fuse programming and all status reads go through the IEEE 1149.1
TAP, and in the field build also through the APB4 slave.

Two builds are shipped on one core. The factory build (top module
``cnm_mbist_factory``) is reached through the TAP only. The field build
(``cnm_mbist_field``) has every port of the factory build and adds an APB4
slave, an interrupt, the online test engine with a way-lock port per bank and
the coherence-event recorder with an event input per bank. Everything below
holds for both builds unless a section says otherwise.

Everything is visible at the ports and registers listed below. Numbers that a
testbench needs are given once, in the section that owns them. The package
``rtl/cnm_pkg.sv`` holds the same constants, types and register addresses for
RTL and testbench use.

Clocks and resets
-----------------

========== ========== ==========================================================
Signal     Frequency  Use
========== ========== ==========================================================
``i_clk``  400 MHz    Cache clock. Everything except the TAP.
``i_tck``  50 MHz     TAP clock. May stop at any time.
========== ========== ==========================================================

``i_rst_n`` resets the ``clk`` domain and is synchronous to ``i_clk``.
``i_trst_n`` resets the TAP and acts asynchronously, as IEEE 1149.1 requires
for TRST, so the TAP is reset even while ``i_tck`` is stopped. This is the one
asynchronous reset of the design. All other state is reset synchronously.

Each domain may be reset alone. What the other domain sees is given under
`Resets of one domain`_.

Ports
-----

All buses are packed structures of ``cnm_pkg``. Bank port buses are arrays of
eight, index = bank.

======================= ====== ===================================================
Port                    Dir    Description
======================= ====== ===================================================
``i_clk``               in     Cache clock
``i_rst_n``             in     Reset of the ``clk`` domain, active low
``i_tck``               in     TAP clock
``i_trst_n``            in     TAP reset, active low, asynchronous
``i_tms``               in     TAP mode select, sampled on the rising edge of TCK
``i_tdi``               in     TAP data in, sampled on the rising edge of TCK
``o_tdo``               out    TAP data out, changes on the falling edge of TCK
``o_tdo_oe``            out    TDO enable, high in Shift-IR and Shift-DR
``i_bist_on_reset``     in     Strap, sampled in cycle 0, the first cycle with
                               ``i_rst_n`` high. 1 runs March C- at power-on.
``o_func_ready``        out    Power-on flow finished, repair loaded and checked
``i_dat_req[b]``        in     Data port request (``dat_req_t``)
``o_dat_ready[b]``      out    Data port ready
``o_dat_rdata[b]``      out    Data port read data, 128 bits
``i_tag_req[b]``        in     Tag port request (``tag_req_t``)
``o_tag_ready[b]``      out    Tag port ready
``o_tag_rdata[b]``      out    Tag port read data, four words of 104 bits
``i_sf_req[b]``         in     Snoop-filter port request (``sf_req_t``)
``o_sf_ready[b]``       out    Snoop-filter port ready
``o_sf_rdata[b]``       out    Snoop-filter read data, two words of 60 bits
``o_efuse``             out    eFuse request (``efuse_req_t``)
``i_efuse``             in     eFuse response (``efuse_rsp_t``)
======================= ====== ===================================================

Both builds also have the logic BIST ports of the cache controller
(``o_cc_*``, ``i_cc_scan_out`` and the ``i_lbist_on_reset`` strap), which
`Logic BIST`_ lists.

The field build adds these ports. All of them are synchronous to ``i_clk``.

======================= ====== ===================================================
Port                    Dir    Description
======================= ====== ===================================================
``i_apb_req``           in     APB4 request (``apb_req_t``): PSEL, PENABLE,
                               PWRITE, PADDR[13:0], PPROT, PSTRB, PWDATA
``o_apb_rsp``           out    APB4 response (``apb_rsp_t``): PREADY, PSLVERR,
                               PRDATA
``o_irq``               out    Interrupt, active high level
``o_lock_req[b]``       out    Way-lock request of bank *b* (``lock_req_t``)
``i_lock_gnt[b]``       in     Way-lock grant of bank *b*
``i_coh_evt[b]``        in     Coherence event of bank *b* (``coh_evt_t``), at
                               most one per cycle, never stalled
======================= ====== ===================================================

The field build also has the supply handshakes of `Low-voltage retention
screening`_ (``o_ret_req``, ``o_ret_level``, ``i_ret_ack``, ``i_pm_hold_req``,
``o_pm_hold_ack``).

Arrays
------

================ ===== ================= ================== ========================
Type             Count Logical           Physical           Array id
================ ===== ================= ================== ========================
data             128   512 x 128         516 x 129          ``bank*16 + way``
tag              32    128 x 104         132 x 105          ``128 + bank*4 + t``
snoop filter     16    128 x 60          132 x 61           ``160 + bank*2 + s``
spare data       4     512 x 128         516 x 129          ``176 + pair``
================ ===== ================= ================== ========================

A tag array holds four ways of 26 bits. Physical rows at and above the logical
depth are the spare rows, so spare row *i* of a data array is physical row
512 + *i*, and of a tag or snoop-filter array physical row 128 + *i*. The top
physical bit (128, 104 or 60) is the spare I/O.

Each bank has four compare slots, and slot *k* of bank *b* is fail lane
``4*b + k``. Data way *w* of bank *b* is on lane ``4*b + (w mod 4)``, tag array
*t* on lane ``4*b + t`` and snoop-filter array *s* on lane ``4*b + s``. A lane
therefore serves four data arrays, one tag array and at most one snoop-filter
array. For example, lane 5 serves data arrays 17, 21, 25 and 29 (bank 1, ways
1, 5, 9 and 13), tag array 133 and snoop-filter array 163. Spare array *p* of
the pair of banks 2\ *p* and 2\ *p* + 1 is on lane ``8*p`` (see `Shared spare
arrays`_).

Bank ports
----------

Each bank has a data, a tag and a snoop-filter port. A port takes a request in
a cycle in which ``valid`` and ``ready`` are both high. Read data appears in the
cycle after the read was taken and is meaningful only in that cycle. Requests
may be issued back to back.

================ ============================================================
Request field    Meaning
================ ============================================================
data ``write``   1 writes ``wdata`` to (``way``, ``addr``), 0 reads it
data ``addr``    {set[6:0], word[1:0]}, the row of the data array
tag ``wstrb``    one bit per tag array of the bank. One bit set writes that
                 array at ``set``. All clear reads all four arrays at ``set``.
sf ``wstrb``     the same for the two snoop-filter arrays
================ ============================================================

``ready`` is low during reset, from reset until ``func_ready``, and during any
offline operation started from the registers (a March run, a repair reload or
a logic BIST session).
In the factory build nothing else lowers it, so a port is either ready every
cycle or not at all.

Through its port, an array behaves as a plain RAM of its logical size: a read
returns the last value written to that word. The repair is invisible. A
power-on flow leaves every word 0, whether it runs March C- or the
initialization sweep. A RUN leaves the words of the arrays in RANGE
undefined and keeps the others, unless it has a low-voltage pause (see
`Resets and commands`_). A RELOAD and a logic BIST session keep every word.
A replaced way holds its words in its spare array.

Logical to physical mapping, for a repaired array:

* Row remap. If a valid, not retired spare entry *i* holds the logical row, the
  access goes to spare row *i*. Otherwise it goes to the physical row of the
  same number.
* I/O shift. With a column entry for failing I/O *k*, logical bit *j* is
  stored in physical bit *j* for *j* < *k* and in *j* + 1 for *j* >= *k*. Without
  one, logical bit *j* is physical bit *j*, and the spare I/O is written 0.

Repair registers
~~~~~~~~~~~~~~~~

Every collar holds the repair of its array in a repair register, laid out as
``repair_reg_t``: four spare entries (valid, retired, row) and one column entry
(valid, failing I/O). A data array's register has 52 bits and a tag or
snoop-filter array's 44, because their rows are 7 bits wide. The register is
one segment of the serial repair chain. Bit 0, the low bit of the column
index, leaves the collar first, and the chain input enters at the valid bit of
spare entry 3. The remap and the I/O shift read the register directly.

The chain enters at the data collar of bank 0, way 0, and runs through the data
collars of each bank in way order, banks 0 to 7, then through the tag collars
of banks 0 to 7, the snoop-filter collars of banks 0 to 7 and last the four
spare-array collars, spare 0 first. One pipeline flop sits between consecutive
segments (the 16 data collars of a bank, its four tag collars, its two
snoop-filter collars, and each spare collar on its own), so the chain is
``CHAIN_LEN`` = 9,027 bits long: 8,768 bits of the cache arrays' registers, 232
of the spare collars and 27 flops. The repair distribution loads it by shifting
the image in, highest id first, and checks it by shifting the same stream
through once more.

The register flops have no hold multiplexer. Every repair register of a bank
runs on one repair clock, made in the bank port by the clock-gate wrapper,
whose enable is latched while the clock is low. The gate is open only in a
chain shift cycle (the repair distribution's shift, common to all collars) and
in a reset cycle of the collars. In the field build the four spare entries of
a data collar each have a gate of their own, which opens in the same cycles
and also in a cycle in which an entry load names that entry of that collar.
A spare array belongs to no bank, so its collar has its own repair clock and
collar reset, which follow the same rules. In the field build its map also
has a gate of its own, which opens for a map load as well.

Reset reaches the gated flops because reset opens the gates. The collars take
their reset from a flop in the bank port, so they see ``i_rst_n`` one cycle
later than the rest of the ``clk`` domain, while the ports are still not ready.
At every edge of the collars' reset the valid bits of the four spare entries
and of the column entry are cleared, and in the field build the spare entries
of a data collar are cleared whole. The other fields (row, retired and failing
I/O) keep shifting along the chain during reset, so they hold undefined values
until the next chain load, which is harmless while the valid bits are clear.
We leave them unreset because an AND gate on each of about 7,900 flops would
cost more than 10% of the collars' area. The field build's data entries get
their reset for free from the AND-OR that the entry load needs anyway. A spare
collar's map follows the same rule: its ``valid`` bit is cleared at every edge
of the collars' reset, and in the field build the whole map is cleared.

Entry load (field build)
~~~~~~~~~~~~~~~~~~~~~~~~

The online engine repairs a live data array with a one-cycle entry load
(``entry_load_t``), broadcast to every bank port. It is taken in every cycle in
which ``valid`` is high. There is no handshake and the port's ``ready`` does
not matter.

=============== ============================================================
Field           Meaning
=============== ============================================================
``valid``       the load is taken in this cycle
``bank``        bank of the data array
``way``         way of the data array
``spare``       entry set to {valid 1, retired 0, ``row``}
``row``         logical row for entry ``spare``
``clear``       also clear entry ``clear_spare`` (valid 0, retired 0)
``clear_spare`` entry to clear
``to_spare``    the spare entries above belong to the spare array of the
                pair of ``bank``, not to (``bank``, ``way``)
``map_load``    also set the map of the pair's spare array to ``map``
``map``         the new map (``spare_map_t``)
=============== ============================================================

The bank port registers the load and the addressed collar's entries change at
the next edge. A request taken in the cycle after the load therefore still uses
the old entries, and requests from the second cycle after the load use the new
ones. For example, a load in cycle 10 that sets spare 1 to row 37 sends a read
of row 37 taken in cycle 11 to main row 37, and one taken in cycle 12 to spare
row 1. After the load a row whose mapping changed reads whatever its new
physical row holds.

Because each spare entry of a field-build data collar has its own clock gate,
a load writes the one or two entries it names and holds everything else without
multiplexers. Every other repair register of the subsystem, including the
column entry and the other two spare entries of the addressed collar, is left
as it was.

================================================== ==============================
Case                                               Outcome
================================================== ==============================
``clear`` with ``clear_spare`` equal to ``spare``  the entry is cleared and nothing
                                                   is set
Load while another valid entry of the collar holds not allowed, the load must
``row`` and is not cleared                         clear that entry
Load in a chain shift cycle                        not allowed
Load in a cycle with ``i_rst_n`` low               ignored
================================================== ==============================

Offline test
------------

Offline tests run in the physical domain. The remap and the shift are bypassed,
so the spare rows and the spare I/O are tested as ordinary cells. A run tests a
set of arrays of one type in sessions. All arrays of a session execute the same
operation in the same cycle, at most ``BUDGET`` arrays at once (1 to 32,
default 16).

Sessions
~~~~~~~~

A session never holds two arrays on the same lane, and it holds arrays of one
type only. We walk each type in its session order. Data position *p* is bank
``(p mod 32)/4`` and way ``4*(p/32) + (p mod 4)``, with integer division, so
positions 0 to 3 are ways 0 to 3 of bank 0, positions 4 to 7 are ways 0 to 3
of bank 1, and position 32 is way 4 of bank 0. Spare, tag and snoop-filter
positions follow the id. Any 32 consecutive positions of a type are on
different lanes.

A run tests the arrays whose ids lie in RANGE (0 to 179 at power-on). The
types are taken in the order data, spare, tag, snoop filter. A first-run session
starts at the first position not yet walked whose array is in the range. It
then takes the arrays of the range at the following positions, in order, until
it holds ``BUDGET`` arrays, the type ends or the next position is 32 past its
first array. The next session starts after the last position walked. With the
full range and a budget of 16, the first data session holds ways 0 to 3 of
banks 0 to 3, the ninth holds the four spare arrays and the twelfth all 16
snoop-filter arrays. At a budget of 3 the spares take two sessions (ids 176
to 178, then 179), and at a budget of 1 four. With RANGE 0 to 19 and a budget
of 16, four sessions are needed, because ids 0, 4, 8 and 12 are all on lane 0:
ids 0 to 3 and 16 to 19, then 4 to 7, 8 to 11 and 12 to 15.

When the analysis runs, every session is followed at once by its retest if
any of its arrays needs one. The retest holds exactly the arrays of the
session that the repeat-run rule sends to a second run and that did not
overflow.

Arrays that overflow in a first run or its retest are rerun after the last
first-run session, in the type order and session order above. A rerun session
takes the first waiting array and, if ``BUDGET`` is 2 or more, the next waiting
array of the same type that is on another lane. Otherwise the first array runs
alone. If a pair overflows again, each array of the pair that overflowed is
then run alone, the earlier one first, before the next pair is formed. Reruns
get their retests like first runs. For example, at a budget of 16 with
overflows at data positions 0, 64 and 65 (ids 0, 8 and 9), id 0 pairs with id
9, and id 8, which shares lane 0 with id 0, is rerun alone after them.

Algorithms
~~~~~~~~~~

The ROM algorithms are those of the Built-In Self-Test (BIST) overview,
section 5, with March B in its usual 17n form. *n* is the physical depth (516
or 132).

=========== ======================================================== ========
ALGO code   Elements                                                  Length
=========== ======================================================== ========
0 MATS+     ⇕(w0) ⇑(r0,w1) ⇓(r1,w0)                                  5n
1 March X   ⇕(w0) ⇑(r0,w1) ⇓(r1,w0) ⇕(r0)                            6n
2 March C-  ⇕(w0) ⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇕(r0)          10n
3 March B   ⇕(w0) ⇑(r0,w1,r1,w0,r0,w1) ⇑(r1,w0,w1) ⇓(r1,w0,w1,w0)     17n
            ⇓(r0,w1,w0)
4 retention ⇑(w0) LV ⇑(r0,w1) LV ⇑(r1)                                    4n
5 init      ⇕(w0)                                                     1n
7 table     elements ELEM0 to ELEM(n-1) of the registers
=========== ======================================================== ========

Either-direction elements run ascending. A descending element visits the
addresses in the exact reverse of the ascending order. A pause element issues
no operation for its programmed number of cycles. Each non-pause element
performs, at each address in turn, its operations in order, one per cycle.
A session adds a few cycles to its operations to start and drain. Their
number is free and may differ between algorithms.

Address order. In column-fast order (the default) the addresses run 0 to n-1.
In row-fast order the data array's address splits into a row field
``addr[9:2]`` (0 to 128) and a column field ``addr[1:0]``, and the row field
runs fastest: 0, 4, 8, ..., 512, 1, 5, ..., 515. Tag and snoop-filter arrays
have no column field, so both orders are the same.

Backgrounds. A run repeats the algorithm for each background selected in
BGSEL, in increasing code order. Bit *j* of the word at physical address *a*
is, before the data value is applied:

================ ====== =========================================================
Background       Code   Bit *j* at address *a*
================ ====== =========================================================
solid            0      0
checkerboard     1      *j*\ [0] XOR *a*\ [0]
row stripe       2      bit 0 of the row field (*a*\ [2] for data, *a*\ [0] else)
column stripe    3      *j*\ [0]
intra-word *k*   4 + k  bit *k* of *j*, for *k* = 0 to ceil(log2 W)
================ ====== =========================================================

W is the physical width, so data has 9 intra-word backgrounds (codes 4 to 12),
tag 8 (4 to 11) and snoop filter 7 (4 to 10). Codes beyond a type's range are
ignored, and an empty selection runs solid. The operation ``w1`` writes the
inverted background, and ``r1`` expects it.

X blocking. A read of a word that has not been written in the current
background pass is not compared and cannot fail.

Analysis and repair model
~~~~~~~~~~~~~~~~~~~~~~~~~

A failing cell is a (physical row, physical bit) that returned a wrong value
in at least one compared read of the run. The repair uses the physical array
with exactly one column excluded: either a main I/O *k*, with the spare I/O in
use and the shift applied, or the spare I/O itself when no column entry is set.
A repair is valid when every row in use (every logical row that is not
remapped, and every spare row that is allocated) has no failing cell in an
included column, and no two spare entries hold the same logical row. A spare
row whose only failing cells lie in the excluded column is usable.

The analysis starts from the fused repair (spare rows and column recorded in
the fuses, retired spares unusable) and finds a valid repair that keeps the
fused allocations and uses the fewest spares in all. An array for which it
finds none is unrepairable. The analysis must find a valid repair for at
least 99% of repairable fault maps, and a map it misses is reported
unrepairable. Which spare index holds which row is free, and
verification must not depend on it. The fail count of an array is the number
of compared reads of the run that returned a wrong value in any bit,
saturating at 255.

Repeat-run rule. The same failure twice is a hard defect, and a changing
failure is a transient. The first run of an array starts from the fused
repair. If its result adds no spare row and no column to the fused repair, the
array is done. Otherwise the array is run a second time, in a retest session of
such arrays only, from the same starting state, and the result of the second
run is kept. A cell that counts as failing in both runs (see below) is hard. A
new spare row of the kept result becomes a fuse candidate when its logical row
holds a hard cell outside the kept excluded column, and a new excluded column
when it holds a hard cell. A new allocation that is not a candidate is
transient. It stays in the repair, so that the cache never uses a failing cell,
but it is never a fuse candidate, and the array is flagged transient. The array
is also flagged transient when an allocation of the first run that the fused
repair did not hold (a spare row for a logical row, or the excluded column) is
missing from the kept result. This comparison is made only when both runs found
a repair.
For example, a cell that fails in the first run only gets a spare row there,
the second run is clean, and the array ends with no new allocation and the
transient flag set. No two arrays of a session share a lane, so no two share
analysis state.

The analysis does not keep every failing cell of a run, so for this rule a run
counts as failing in these cells:

- every cell that returned a wrong value in the run,
- every cell of a row, main or spare, that failed in two or more columns,
  because the analysis keeps such a row only as a whole,
- every cell of the main column that the run's repair excludes as a new column
  entry, in every row, because the analysis stops recording that column.

A row that failed in the excluded column (new or fused) and in exactly one
other column may count either way, because which of the two the analysis keeps
depends on the order of its fails. Cells that the fused repair takes out of use
(main rows on fused spare rows, retired spare rows and the fused column) take
no part. When the new column of the kept result is judged, a first-run row that
failed in two or more columns is not looked at if it is a main row that the
kept repair spares, whose spare row is then a candidate itself, or a spare row
that the kept repair leaves unused. The rule never leaves a cell that failed in
both runs out of the fuses, but it can fuse a transient where a run's record is
coarse. In the examples below, cell (30, 11) fails in both runs.

=============== ============================ ============================ ============== =========
Case            First run                    Second run, kept             Fuse candidate Transient
=============== ============================ ============================ ============== =========
column to row   rows 31 to 35 also fail in   only (30, 11) fails, so row  spare row of   set
                column 11, which is excluded 30 takes a spare row         row 30
row to column   only (30, 11) fails, so row  rows 31 to 35 also fail in   column 11      set
                30 takes a spare row         column 11, which is excluded
same column     rows 31 to 35 also fail in   rows 40 to 44 also fail in   column 11      clear
                column 11, which is excluded column 11, which is excluded
=============== ============================ ============================ ============== =========

Column 11 would also be a candidate in the last case without cell (30, 11),
because each run counts it as failing in every row.

Fused spare rows follow one rule of their own. A fused spare row that the kept
run finds failing in a column that the kept repair includes is retired, and its
row is given another spare. The retire and the new spare of that row are both
fuse candidates when the first run also counted the spare row as failing in a
column that the kept repair includes, in any cells. Otherwise both are
transient: the image holds the retire and the new spare, neither is a
candidate, and the array is flagged transient. A fused spare row that the first
run retired and the kept run keeps stays in use as it was, and the array is
flagged transient. For example, row 100 is on fused spare 0, and spare row 0
fails at bit 40 in the first run and at bit 90 in the kept run. Spare 0 is
retired as a candidate and the spare that now holds row 100 is a candidate
too, so a later power-on without BIST still finds row 100 on a good spare. Had
spare row 0 failed at bit 90 in the kept run only, the fuses would keep row 100
on spare 0.

Fail lanes keep the analysis to one event per cycle. A lane drops the reports
that cannot change its array's repair: every report once the array is
unrepairable, single-cell reports in the excluded column, and an exact repeat
of the report it queued last when no read of another address came between the
two. When both entries of its queue are full, the March engine is held. A
single-cell report that still finds no room is forgiven if its column proves
to be a must-repair column before the run ends, because that column's
exclusion covers it. Any other report that finds no room overflows the lane.

If the first run of an array is unrepairable, the array is retested too, and
then every allocation of the kept result that is not fused, and every retire of
a fused spare row, counts as hard.
A hard defect left out of the fuses costs more than a spare fused for a
transient. Among valid repairs with the fewest spares, the analysis prefers no
column repair, then the lowest column.

A lane that cannot keep up with its fails overflows. The array's result for
that run is discarded, and the array is rerun after the pass in a session of
at most two arrays (see Sessions). An array that overflows when run alone is
reported with ``overflow`` and ``unrepairable`` set.

Power-on flow
-------------

After ``i_rst_n`` rises the subsystem, with every port not ready:

1. clears the result file and the repair image,
2. loads the fuse records into the image,
3. if ``i_lbist_on_reset`` is 1, runs a logic BIST session of the cache
   controller with the power-on settings (see `Logic BIST`_),
4. if ``i_bist_on_reset`` is 1, runs March C- with the solid background over all
   180 arrays in the sessions of the Offline test section, with the analysis,
   the retest sessions and the overflow reruns; if it is 0, writes 0 to every
   word of every array in the same first-run sessions, without analysis,
5. with BIST, allocates the spare arrays (see `Allocation`_),
6. loads the repair image into the collars through the serial chain and reads it
   back to check it,
7. raises ``o_func_ready`` and every port's ``ready``.

Without BIST and without the logic BIST session the write sweep does not wait
for the fuse load, because it touches no repair. It runs beside steps 1 and 2,
and the chain load of step 6 starts when both have ended. With
``i_lbist_on_reset`` set, step 4 starts in the cycle after the session's
results are set, whichever of March C- and the sweep it is. The 150,000-cycle
target is for the flow without the session.

If the chain check fails, ``func_ready`` stays low and STATUS.CHAIN_ERR is set.
CTRL.RELOAD retries the load. POWERON is *c* - 1, where *c* is the cycle in
which ``o_func_ready`` rises (after a failed chain check, or while the
not-nominal flag or an acknowledged hold keeps it low after the flow, the
cycle in which it would have risen) and cycle 0 is the first cycle with
``i_rst_n`` high.
``o_func_ready`` and the ports' ``ready`` rise in the same cycle and fall in
the same cycle. With a budget of 16 this is at most 150,000 cycles for the
fault populations of the power-on test.

At a budget of 16 the first runs take 12 sessions: 8 data sessions and the
spare session of 5,160 cycles each (March C- is 10n with n = 516) and 3 tag
and snoop-filter sessions of 1,320 cycles, 50,400 cycles of March operations
in all. A retest costs one more session of the same length for each first-run
session that has a failing array. The worst case without overflow, with every
first-run session followed by its retest, is therefore 24 sessions and 100,800
cycles of March operations. The chain load and check add about 18,100 cycles,
the fuse load about 700, the analysis about 35 cycles per array at the end of
each run and the spare allocation about 100, which gives about 132,000 cycles
in all. An overflow rerun of data arrays adds a session of 5,160 cycles and,
if it needs one, a retest of the same length, so in that worst case the limit
leaves room for one such rerun.

Result file
-----------

One 32-bit entry per array, ids 0 to 179, read through SEL and RESULT. Entries
are cleared at power-on and written when the array's kept run ends, so a
first run that a retest or rerun replaces writes none. The
``replaced``, ``spare`` and ``in_use`` fields are written by the spare
allocation at the end of a pass with the analysis (see `Allocation`_).

========= ================ ======================================================
Bits      Field            Meaning
========= ================ ======================================================
0         tested           the array was tested since power-on
1         failed           the kept run saw at least one failing read
2         unrepairable     no valid repair was found
3         transient        the repeat-run rule found a transient failure
4         overflow         the array's lane overflowed in its last run
5         repaired         at least one spare row or the spare I/O is in use
8:6       rows_used        spare rows in use, fused ones included
9         spio_used        the spare I/O is in use
13:10     spare_bad        spare row *i* failed in an included column
14        spio_bad         a cell of the spare I/O failed
15        hard             the run added at least one fuse candidate
23:16     fail_count       failing reads of the kept run, saturating at 255
24        replaced         data array: replaced by its pair's spare array
26:25     spare            data array: index of the spare array that replaces it
27        in_use           spare array: its map is valid
31:28     reserved         0
========= ================ ======================================================

An unrepairable result reads 0 in ``repaired``, ``rows_used`` and
``spio_used``, and its ``spare_bad`` and ``spio_bad`` are free, because the
lanes drop reports once the array is unrepairable. A spare that the fuses
retired sets ``spare_bad`` or ``spio_bad`` only when it failed in the run.

Repair image
------------

One 64-bit entry per array (``img_entry_t``), ids 0 to 179, the master copy
of the repair, followed by the four map words of the spare arrays (see `Shared
spare arrays`_). It is read through SEL, IMAGE_LO and IMAGE_HI.

========= ================ ======================================================
Bits      Field            Meaning
========= ================ ======================================================
12i+0     spare[i].cand    fuse candidate (row map, or retire when ``retired``)
12i+1     spare[i].fused   the entry comes from a fuse record
12i+10:2  spare[i].row     logical row (7 bits used for tag and snoop filter)
12i+11    spare[i].valid   spare row *i* replaces ``row``
48        col.cand         fuse candidate
49        col.fused        the entry comes from a fuse record
56:50     col.idx          failing main I/O
57        col.valid        the spare I/O replaces ``idx``
61:58     retired[i]       spare row *i* is retired and never used
62        spio_retired     the spare I/O is retired
63        reserved         0
========= ================ ======================================================

The chain loads each collar with ``valid & ~retired`` for every spare entry
and ``col.valid & ~spio_retired`` for the column.

A retired spare row with ``valid`` 0 keeps the ``addr`` field of its retire
record in ``row``: bit 7 set names the only main column it failed in, given by
bits 6:0, and ``row`` 0 retires it whole. A retired entry with ``valid`` 1
(the old spare of a soft repair) is retired whole. For example, spare row 3 of
array 40 retired for a weak cell at bit 11 reads ``retired[3]`` = 1,
``spare[3].valid`` = 0 and ``spare[3].row`` = 0x08B.

Fuses
-----

The eFuse holds 128 records of 32 bits. A blown bit reads 1 and cannot be
cleared.

========= ========= =============================================================
Bits      Field     Meaning
========= ========= =============================================================
31        seal      programmed last, 1 marks a complete record
30:29     kind      1 row map, 2 column map, 3 retire, 0 array map
28:21     id        array id (array map: the replaced data array, or 0)
20:19     spare     spare row index (array map: the spare array)
18:10     addr      logical row (row map), failing I/O (column map). For a
                    retire record, addr[8] = 1 retires the spare I/O and 0 the
                    spare row ``spare``, which addr[7] = 1 retires except in
                    main column addr[6:0]. For an array map, 0 maps and 256
                    marks the spare array bad.
9:8       reserved  0
7:0       crc       check over bits 30 down to 8
========= ========= =============================================================

The check is computed by an 8-bit MISR of the signature unit (see
`Signature unit`_) with polynomial x^8 + x^2 + x + 1, starting from 0xFF, fed
bits 30 down to 8 one per clock on input y0 with the other inputs 0. Bit
*i* of the check byte is stage q(*i* + 1) of that MISR. The nonzero start
value stops a record whose programming was cut short from checking good by
chance, and the seal bit, programmed last, marks the record complete.

Power-on load. Every slot is read in order. An all-zero slot is blank. A slot
that is sealed, has a good check and a known kind is applied to the image:

* row map: spare ``spare`` of array ``id`` becomes valid for ``addr`` and fused,
  and any other valid spare entry of the array for the same row is cleared. A
  spare row retired with a column (``valid`` 0, ``row`` bit 7 set) is no
  longer retired;
* column map: the column entry becomes valid for ``addr`` and fused;
* retire: the spare row (or the spare I/O) is marked retired and its entry is
  cleared, and a spare row retired with a column gets addr[7:0] in ``row``.

An entry that the load clears has all its fields 0, apart from the ``row`` of
a spare row retired with a column.

A later record for the same spare wins. A row map of a tag or snoop-filter
array uses the low 7 bits of ``addr``. Array-map records are described in
`Shared spare arrays`_. Any other non-blank slot is bad, including a row map,
column map or retire record whose ``id`` is 180 or above. Bad slots are
counted (FUSE register), skipped and never reused. New records are appended
after the last slot used (FUSE).

Programming (CTRL.FUSE_PROG) appends one record for each fuse candidate, in
array id order, and then one for each candidate map word (see `Shared spare
arrays`_). A spare row that is retired gets a retire record, with
addr[7:0] taken from ``row`` when ``valid`` is 0, and any other candidate
spare a row map. Within an array the row maps of spare rows 0
to 3 come first, then the column map, then the retire records of spare rows 0
to 3 and of the spare I/O. The maps go first because a row map alone moves
its row off an older spare, so a reset, FUSE_FULL or a failed read-back
between the records never leaves a row that a retire took off its spare
without its new map. For the same reason, once a map record of an array has
failed in both slots, the retire records of that array are not written and
stay candidates for the next FUSE_PROG. In the field build programming starts
only while no online soft repair holds the image, and a command accepted while
one does waits for it (see `Soft repair and fuse programming`_).
For each record the one-bits of bits 30 to 0 are programmed one at a time and
read back, then the seal bit is programmed and read back, then the image entry
is marked fused and no longer a candidate. If a read-back differs the record is
left unsealed and counted as bad, FUSE_ERR is set and the record is tried
once more in the next slot. A record that fails in both slots keeps its
candidate flag, so the next FUSE_PROG tries it again. If no slot is left, FUSE_FULL is set and programming stops. A reset
during programming leaves at most one unsealed record, which the next power-on
counts as bad.

eFuse interface. ``o_efuse.req`` is a one-cycle request issued only while
``i_efuse.busy`` is low, with ``prog`` = 0 to read the word at ``addr`` and 1 to
blow bit ``bit_sel`` of it. A read request carries ``bit_sel`` 0, and every
field of a request is known. ``busy`` is high from the next cycle until the
operation ends, for at least one cycle. After a read, ``rdata`` holds the word
from the first cycle in which ``busy`` is low again until the next request.

Shared spare arrays
-------------------

An array whose defects exceed its own spare rows and spare I/O (a dead macro,
a bit-line cluster) would cost the cache a way for good. Four spare data
arrays replace such arrays whole. Spare array *p* (id ``176 + p``, *p* = 0 to
3) serves the pair of banks 2\ *p* and 2\ *p* + 1 and can replace any one of
the pair's 32 data arrays. It is an ordinary data array with its own collar,
spare rows, spare I/O and repair register, so it is tested, analysed, repaired
and fused like any other array.

Map
~~~

Each spare collar holds a map (``spare_map_t``) above its repair register:

========= ======= ===========================================================
Bits      Field   Meaning
========= ======= ===========================================================
5         valid   the spare replaces (``bank``, ``way``)
4         bank    0 for bank 2\ *p*, 1 for bank 2\ *p* + 1
3:0       way     way of the replaced data array
========= ======= ===========================================================

The spare collar's chain segment has 58 bits: the 52 bits of a data repair
register and the map above them. The chain input enters at the map's ``valid``
bit, and bit 0 of the repair register still leaves first, so the map is the
last part of the segment to leave. The four spare segments follow the
snoop-filter segments in the chain, spare 0 first, each behind one pipeline
flop like the other segments (see `Repair registers`_). The chain loads a map
with ``valid & ~bad`` of its image word, and the chain check reads the map
back with the rest of the segment.

With a valid map, bank *b* = 2\ *p* + ``bank`` sends every data request for
``way`` to the spare array, with the spare's row remap and I/O shift, and
never enables the replaced array's macros. The other bank of the pair and the
other ways are unaffected. The spare's read word joins the bank's way
selection, so read data still appears in the next cycle. A map changes only
at a chain load or, in the field build, at an entry load, and requests use a
new map from the second cycle after an entry load, as for spare rows.

In functional mode the spare array takes its requests from bank
2\ *p* + ``bank`` whether or not ``valid`` is set, so the online engine can
reach the spare through that bank before the map is valid (see `Migration
(field build)`_). The engine marks such a request for the spare, and it then
goes to the spare with the spare's row remap and I/O shift whatever its way.
It must come from the bank that ``bank`` names, because no request of the
other bank of the pair ever reaches the spare. In that other bank, way
``way`` is its own array as usual. In offline test the spare takes its
requests from bank 2\ *p*, whatever the map holds.

The spare drives one read word for each bank of its pair. A word is zero
unless the spare took a read for that bank in the previous cycle, so a bank
ORs only its own reads of the spare into its way selection and the other bank
never sees them. In offline test every read of the spare is for bank 2\ *p*,
so a test read of the spare returns nothing at bank 2\ *p* + 1, and its slot
0 compares only its own arrays.

Offline test
~~~~~~~~~~~~

Spare array *p* is tested through bank 2\ *p* on lane ``8*p`` (slot 0 of bank
2\ *p*). The spares are a type of their own, walked between data and tag, so
the type order of a run is data, spare, tag, snoop filter. Spare positions
follow the id, and the four spare lanes are distinct, so the spares form one
session at any budget of 4 or more. A session never holds two arrays on one
lane. The analysis treats a spare like a data array, and the original array of
a valid map is still tested in every run that covers it. RANGE runs to 179,
and the power-on flow covers ids 0 to 179.

Allocation
~~~~~~~~~~

After the last run, retest and rerun of a pass (a power-on flow with BIST or
a RUN) and before the chain load, each pair's spare is given to at most one
data array. A data array of the pair needs the spare when its kept result is
unrepairable, its range covered it in this pass and it is not already
replaced. Its need is *hard* when the first run was unrepairable too, and
*kept only* otherwise. An array that overflows when run alone has no retest,
and its need is hard, because its first run overflowed as well. The spare is
free when its map is not valid, it is not bad, and its own kept result since
the last power-on is tested and not unrepairable. A result from a first run
that a retest or rerun replaces is not a kept result, so an array that is
unrepairable in its first run and repairable in its retest needs nothing.

=============================================== ==============================
Case                                            Outcome
=============================================== ==============================
one array needs a free spare, hard              mapped, map fuse candidate
one array needs a free spare, kept only         mapped, not a candidate, the
                                                array's transient flag set
two or more arrays need it                      a hard need wins over a kept
                                                only need, the lower id wins
                                                between equal needs, the others
                                                stay unrepairable
spare map already valid (from fuses or an       the map stays, whatever the
earlier pass)                                   replaced array does later, and
                                                the needing array stays
                                                unrepairable
spare bad, untested since power-on, or its own  no map, the array stays
kept result unrepairable                        unrepairable
mapped spare whose own later result is          the map stays, and the way is
unrepairable                                    unrepairable (STATUS.IN_USE_UNREP)
=============================================== ==============================

A replaced array's own new allocations, in the pass that maps it and in every
later one, are never fuse candidates, so they spend no fuse slots. At the end
of every pass with the analysis, the replaced array of each valid map has
every ``cand`` bit of its image entry cleared, so candidates of its own
from an earlier pass are dropped as well. Its result entry still shows what
its run found, ``hard`` included.

The result entry of a replaced data array has ``replaced`` set and ``spare`` =
*p*, and the spare's entry has ``in_use`` set. Both are written at the end of
every pass with the analysis for every valid map, a map from the fuses
included, after the analysis has written the pass's results, so a later RUN
that tests either array keeps them. A power-on without BIST writes no result
entries, so there they stay 0 and SPARE_MAP shows the maps. A map given to a
kept-only need also sets STATUS.TRANSIENT.

STATUS.IN_USE_UNREP (bit 13, sticky) is set at the end of a pass when an
array in use is unrepairable: a data array that is not replaced, a spare with
a valid map, or any tag or snoop-filter array. Only the kept results of the
pass count, so an array outside the pass's RANGE never sets it. The bit is set
after the last pair is allocated and before the chain load starts.
STATUS.UNREPAIRABLE keeps its meaning and is set by any unrepairable result.

For example, in a power-on flow with BIST id 33 is unrepairable in its retest
only and id 57 is unrepairable in both runs, both in pair 1. Id 57 has the
hard need and gets spare 1 (map word 181 = valid, bank 1, way 9, ``cand``),
id 33 stays unrepairable and STATUS.IN_USE_UNREP is set. Id 57's image entry
loses its candidates, and its result entry reads ``replaced`` with ``spare``
= 1.

The pairs are allocated in order, 0 to 3, and the allocation adds at most
about 100 cycles to a pass.

Image and fuses
~~~~~~~~~~~~~~~

Image words 180 to 183 hold the maps of spares 0 to 3 (``img_map_t``):

========= ======= ===========================================================
Bits      Field   Meaning
========= ======= ===========================================================
5:0       map     valid, bank and way as in the collar
6         fused   the map comes from a fuse record
7         cand    fuse candidate: a map record, or a bad-marking record when
                  ``bad`` is set
8         bad     the spare is never used
63:9      -       0
========= ======= ===========================================================

An array-map record has kind 0 and the seal set, so an all-zero slot is still
blank. ``spare`` is *p*, ``id`` is the replaced data array, which must lie in
banks 2\ *p* and 2\ *p* + 1, and ``addr`` is 0. A map record with ``addr``
256 (bit 8 alone) and ``id`` 0 marks spare *p* bad and clears its map. Any
other kind-0 record is bad: it is counted in FUSE and skipped. Row map,
column map and retire records of the spare arrays (ids 176 to 179) follow the
rules of the data arrays, with nine-bit rows.

At power-on the records are applied in order. A map record writes the whole
map word, so a later record for the same spare wins whatever came before:

============== ===========================================================
Record         Map word after it
============== ===========================================================
map            valid 1, ``bank`` = bit 4 of ``id``, ``way`` = bits 3:0 of
               ``id``, fused 1, cand 0, bad 0
bad mark       valid, ``bank`` and ``way`` 0, fused 1, cand 0, bad 1
============== ===========================================================

For example, a bad mark for spare 2 followed by a map of array 70 leaves
spare 2 mapped to bank 4, way 6.

A map word is a fuse candidate when ``cand`` is set together with ``bad`` or
``valid``. FUSE_PROG appends one record for each candidate map word after the
records of the 180 arrays, spare 0 first: a bad mark when ``bad`` is set,
and otherwise a map record naming array (2\ *p* + ``bank``) * 16 + ``way``.
After the seal the word is marked fused and not a candidate, and nothing
else in it changes. A word with ``cand`` set and neither ``bad`` nor
``valid`` gets no record and keeps its ``cand`` flag. Read-back failures, a
full eFuse and a reset during programming are handled as for the other
records, so a map record that fails in both slots stays a candidate.

Migration (field build)
~~~~~~~~~~~~~~~~~~~~~~~

The online engine moves a live way onto its pair's spare in two cases: a
slice finds a hard fault whose soft repair gives up for lack of a usable spare
row, and software writes ONL_MIGRATE naming a bank and way. The migration runs
in the engine's stolen cycles like a slice and counts as a slice for
``ONL_STATUS`` bit 11, the offline commands and the interval. The engine knows
which way each spare replaces from the maps the spare collars hold, so a slice
never needs the image for that.

A soft repair that gives up migrates when the map of the pair's spare is not
valid, the spare is usable (tested since power-on with a kept result that is
not unrepairable) and no offline command waits for the slice to end.
Otherwise it logs ``UNREPAIRABLE`` as before. A command stays pending until
the engine is between slices (``ONL_STATUS`` state 0 or 1) with the ports
functional and no offline command accepted or waiting, and it is then taken
before any slice that would start in the same cycle. It needs neither
``ONL_CTRL.EN`` nor an initialized way. Its steps:

0. The engine reads the spare's map word from the image, which takes the image
   as soft repair does (the read waits while fuse programming is busy), and
   holds it to the end. A valid or bad map, or a spare that is not free (see
   `Allocation`_), stops the migration here with ``MIGRATE_REFUSED``, after
   the word is written back as read.
1. Spare test. One map load sets the map to {valid 0, ``bank``, ``way``},
   which steers the spare's requests to bank *b*. The engine runs a
   destructive March C- on the spare through bank *b*'s data port in the
   logical domain, with the spare's repair, with the solid background. Each
   read XORed with its expected word is folded into the online MISR, which
   must end at zero. A failure marks the spare bad (image ``bad`` and
   ``cand``), logs ``SPARE_BAD`` with address 1 and ends the migration.
2. Copy. The engine requests the way lock for (*b*, *w*) as a slice does.
   After the grant it reads every word of the way, writes it to the spare and
   folds the word into the prediction MISR. It then reads the spare back into
   the test MISR. Reads and snoops go on meanwhile and are served by the
   original way. A signature mismatch marks the spare bad, logs ``SPARE_BAD``
   with address 2 and releases the lock. The lock timeout counts from the
   request as in a slice and logs ``LOCK_TIMEOUT`` with address 0, and the
   map word is then written back as read.
3. Switch. One map load sets the map valid. The image map word is written
   with the map valid, ``cand`` set and ``fused`` clear, the repair event
   pulses, ``MIGRATED`` is logged with address 0 and the lock is released.

The spare's operations carry the ``spare`` flag of the data port request, so
the bank port sends them to the spare with its remap and I/O shift, and they
leave the port's polarity tables of the way alone. The spare test takes
exactly 10 x 512 operations (the initial ``w0`` element and the four March
elements, then the final read), and the copy 3 x 512: a read of the way and a
write of the spare for each word in ascending order, then a read of each
spare word in ascending order. Neither reads back its writes. A functional
write to the way in step 1 is no write hit: it goes to the original way and
aborts nothing.

A map load is an entry load with ``map_load`` and ``to_spare`` set, so like
every entry load it also loads a spare entry, here one of the spare collar.
The engine picks that part so that no remap changes: it clears the lowest
entry that the remap does not use (not valid, or retired), or, when all four
are in use, it sets entry 0 to the row it already holds. For example, with
spare rows 0 and 1 of the spare holding rows 12 and 40, the load clears entry
2. The engine sends map loads only in steps 1 and 3. The first spare
operation of step 1 is taken two cycles after the load at the earliest, so it
already reaches the spare. In step 3, with the load in cycle
*L* and the map word's write granted in cycle *w* (*w* >= *L*), the repair
event pulses in *w* + 1 and the ``MIGRATED`` entry appears in *w* + 2, the
timing of ``REPAIRED``. ``req`` falls no earlier than *w* + 4, so every write
to the way reaches the spare.

After a soft repair that gave up, the engine releases the way lock at step 0,
as its slice would, and keeps any pinned word: reads of that word are served
from the pin and writes update it through steps 1 and 2, and the pinned value
is written to the spare and folded into the prediction MISR in place of the
word read. The pin is released with the ``MIGRATED`` entry, in *w* + 2, while
the lock still keeps writes away, or written back as at a slice end if the
migration stops early. No ``UNREPAIRABLE`` entry is written when the migration
follows. A migration by command has no pin.

A migration ends with exactly one log entry, and the map word is written
before it in every case but a stop in step 0 that came before the read was
granted, when there is nothing to write back:

================================ =============================================
Meets                            Outcome
================================ =============================================
FUSE_PROG accepted before step 0 programming first, the migration waits at
reads the image                  step 0 and requests no lock meanwhile
FUSE_PROG accepted from step 0   accepted, programming starts after the
to the switch                    migration has written the map word, so its
                                 records include a new map
RUN, RELOAD or LBIST whose stop  the migration stops at once, the lock is
reaches the engine in step 0, 1  released, the pin is written back, the map
or 2 (the step in the cycle BUSY word is written back unchanged and
rises)                           ``MIGRATE_STOPPED`` is logged with the step
                                 as its address; the command then runs
RUN, RELOAD or LBIST whose stop  the switch completes, then the command runs
reaches the engine in the cycle
of the switch load or later
RUN, RELOAD or LBIST waiting     no migration, ``UNREPAIRABLE`` as before
when a soft repair gives up
``i_rst_n`` in any step          the migration ends at once, the map comes
                                 back from the image at the chain load
write hit in step 1              no abort, the spare holds no live data
write to the way in step 2       held by the controller under the lock
ONL_MIGRATE write while a        refused with ``err`` and not stored; nothing
command is pending or a          else is checked at the write, the refusals
migration runs                   of step 0 cover the rest
================================ =============================================

A slice of a replaced way tests the spare, because the bank sends the way's
requests there. Its soft repair reads and writes the spare's image entry
(id ``176 + p``), and its entry loads set ``to_spare``, so they change the
spare collar's entries. When such a repair gives up, the map is valid and the
way is logged ``UNREPAIRABLE``.

Registers
~~~~~~~~~

======= ============== ===== ======================================================
Address Name           Reset Fields
======= ============== ===== ======================================================
0x00D   SPARE_MAP      0     read-only, both builds. Byte *p* for spare *p*: [3:0]
                             way, [4] bank, [5] valid, [6] fuse candidate, [7] bad
0x04E   ONL_MIGRATE    0     field build, the migration command (see the online
                             engine's registers)
======= ============== ===== ======================================================

SEL 180 to 183 reads the map words through IMAGE_LO and IMAGE_HI.

SPARE_MAP holds no state of its own. A read of it makes the register file
read image words 180 to 183 one after the other, spare 0 first, so it
answers later than a direct register, as IMAGE_LO does, and leaves SEL
unchanged. Byte *p* is map word 180 + *p* as the image returned it for that
read. A map word written while the access is in progress therefore shows
its old or its new value, and the four bytes need not come from one cycle.
The ``fused`` flag is not shown. A write to SPARE_MAP is ignored.

The online engine's log kinds, ``ONL_STATUS`` states and counters for the
migration are given with its registers.

Low-voltage retention screening
-------------------------------

A cell whose data-retention voltage has drifted up with age holds its data at
the nominal supply and loses it when the array supply is lowered, which the
chip does in its idle states. The field build screens for such cells with an
ordinary RUN whose algorithm has low-voltage pauses: the arrays are written
with a known pattern, the power controller lowers their supply for the pause,
and the following reads find the cells that lost their data. Failures go
through the fail lanes, the analysis, the repeat-run rule, allocation with the
shared spare arrays, the chain load and the fuse candidates like any other
failure. A screen needs no command of its own. Software quiesces the cache as
for any RUN.

Only the 180 cache arrays sit on the lowered supply. The repair image, the
result file, the analysis lane state, the online hash RAM, the recorder RAM
and every flop stay at nominal.

Supply ports (field build)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The power controller runs on a clock of its own. Each input passes a two-flop
synchronizer, and each output comes straight from a flop that ``i_rst_n``
clears.

======================= ====== ===================================================
Port                    Dir    Description
======================= ====== ===================================================
``o_ret_req``           out    Screen request: lower the array supply to
                               ``o_ret_level``
``o_ret_level[1:0]``    out    Retention level, stable while ``o_ret_req`` is
                               high and at the pins no later than 250 ps
                               after ``o_ret_req`` rises. The power
                               controller defines the four levels, lower
                               codes nearer nominal.
``i_ret_ack``           in     Acknowledge: high while the array supply is away
                               from nominal or moving
``i_pm_hold_req``       in     Hold request: the power controller wants the
                               arrays before an idle state lowers their supply
``o_pm_hold_ack``       out    Hold acknowledge: no array is accessed, and the
                               supply may move
======================= ====== ===================================================

Both are four-phase handshakes. The power controller must keep this contract:

* it raises ``i_ret_ack`` early enough that the synchronized acknowledge is
  high within RET_ACK_MAX = 64 cycles of ``clk`` after ``o_ret_req`` rises,
  and before it moves the supply,
* it keeps ``i_ret_ack`` high while the supply is away from nominal or moving,
  and drops it only once the supply is back at nominal and ``o_ret_req`` is
  low, also when the request was withdrawn before the acknowledge rose,
* it moves the supply for an idle state only while ``o_pm_hold_ack`` is high,
  and then raises ``i_ret_ack`` as for a screen.

The synchronized acknowledge is ``i_ret_ack`` two cycles later. A low
synchronized acknowledge therefore means a nominal supply, with two
exceptions: the RET_ACK_MAX cycles after a request that fell before it was
acknowledged, and the time after ``i_rst_n``, when the subsystem cannot know
whether a request was pending. From the end of every ``i_rst_n`` and from the
fall of every request whose synchronized acknowledge is low in its last high
cycle, the subsystem is *settling* until the synchronized acknowledge has been
low for RET_ACK_MAX consecutive cycles. Such a request was either never
acknowledged or had its acknowledge withdrawn, and we treat both alike
because a power controller that withdrew its acknowledge may still be moving
the supply. Cycle 0 of the reset case is the first cycle with ``i_rst_n``
high, so with ``i_ret_ack`` low throughout the subsystem is nominal from
cycle RET_ACK_MAX.

``o_ret_req`` is raised only from a cycle in which the subsystem is not
settling and ``o_pm_hold_ack`` is low, so a settling time never starts while
another runs. An engine request that comes earlier waits, and after a reset
with ``i_lv_req`` high from cycle 0 and ``i_ret_ack`` low, ``o_ret_req`` rises
in cycle RET_ACK_MAX + 1.

Not nominal. The supply counts as not nominal while ``o_ret_req`` is high, the
synchronized acknowledge is high, the subsystem is settling, or
``o_pm_hold_ack`` is high. The scheduler, the March engine, the bank ports and
the online engine all see one registered flag for this. While it is set, no
array chip enable is asserted, for a functional access or a test, and no port
is ready. ``o_func_ready`` falls and rises with the ports' ``ready`` while the
flag is set and while a hold is acknowledged, and the ports' ``ready`` rises
in the cycle after the flag falls. RET_STATUS shows the flag. The flag is set
in the same cycle as a request, a hold acknowledge or the settling state. It
follows the synchronized acknowledge one cycle later, which matters only for
an acknowledge that rises unasked: under the contract the acknowledge rises
only while a request or the hold acknowledge already holds the flag.

The flag is set in a cycle when ``o_ret_req`` or ``o_pm_hold_ack`` is high or
the subsystem is settling in that cycle, or when the synchronized acknowledge
was high in the cycle before. It therefore rises with the request and the
hold acknowledge, and it falls one cycle after the synchronized acknowledge,
in a plain screen in cycle *F* + 3 with *F* as below. A spurious acknowledge
sets it one cycle after it rises. That cycle is still at nominal supply,
because the power controller raises ``i_ret_ack`` before it moves the supply.

Algorithm
~~~~~~~~~

A pause element whose bit 6 is set is a low-voltage pause. Its own pause
length is not used. It lasts RET_PAUSE cycles, counted from the rise of the
synchronized acknowledge, so that the supply's ramp down belongs to the pause.
The ROM gives ALGO code 4, the retention algorithm:

    ⇑(w0) LV ⇑(r0,w1) LV ⇑(r1)

which is 4n operations and two low-voltage pauses per background. The element
table can place low-voltage pauses anywhere, first and last included, and
back to back.

One low-voltage pause runs these steps, with *A* the cycle in which the last
array access of the element before it is presented at the macros:

1. The drain. No operation is issued while the last read of the element before
   leaves the compare slots and the fail lanes take its report.
   ``o_ret_req`` rises with the copied level in cycle *A* + 5.
2. The engine waits for the synchronized acknowledge. If ``i_ret_ack`` is
   first high at the pin in cycle *K*, the synchronized acknowledge is high
   from cycle *K* + 2.
3. The pause. ``o_ret_req`` falls in cycle *K* + 3 + *P*, where *P* is the
   pause length below. With *P* = 0 the request falls as soon as the
   acknowledge is seen.
4. The engine waits for the acknowledge to fall. If ``i_ret_ack`` is first low
   at the pin in cycle *F*, the next element presents its first access at the
   macros in cycle *F* + 5. After many failing reads the fail lanes can still
   be passing reports to the analysis at that point, and the access then
   waits for them as any operation does.

The acknowledge delays are counted from the change of ``o_ret_req`` to the
change of the synchronized acknowledge, which is how RET_ACK_MAX is counted
too: *R* = *K* + 2 - (*A* + 5) and *D* = *F* + 2 - (*K* + 3 + *P*). A
low-voltage pause between two elements then takes the access stream from
cycle *A* to cycle *A* + 1 + *P* + *R* + *D* + 8. The engine adds exactly 8
cycles per pause beyond the pause length and the two acknowledge delays.
Where a low-voltage pause comes first in a session, or follows another
low-voltage pause, only the order of the steps is specified, not the cycle of
the request.

Pause length. RET_PAUSE holds a 24-bit count and a 2-bit prescale, and
*P* = count x 16\ :sup:`prescale` cycles. At 400 MHz the count alone reaches
about 42 ms, and prescale 1 reaches about 671 ms, so pauses of 1 us (count
400) to 100 ms (prescale 1, count 2,500,000) are set exactly.

Screen length. Each session runs the whole algorithm with its own pauses, and
so does each retest and rerun. Against the same RUN with the table algorithm
⇑(w0) ⇑(r0,w1) ⇑(r1), which has the same 4n operations and no pauses, a
screen with ALGO 4 that sees the same failures is longer by exactly

    sum over sessions of 2 x B x (*P* + 8)  +  sum over pauses of (*R* + *D*)

cycles, where B is the number of backgrounds. At a budget of 16 over ids 0 to
179 with one background there are 12 first-run sessions, 8 data sessions and
the spare session with n = 516 and 3 tag and snoop-filter sessions with
n = 132, so the March operations take 4 x (9 x 516 + 3 x 132) = 20,160 cycles
and the 24 pauses 24 x (*P* + 8) cycles plus their acknowledge delays. At a
budget of 32 there are 7 sessions and 14 pauses.

Factory build. The factory build has no supply ports. The ROM, the element
table and RET_PAUSE are the same, and a low-voltage pause is a plain pause:
the engine drains, waits *P* cycles and goes on, with the access stream
taking cycle *A* to cycle *A* + 1 + *P* + 8. The supply is set by the tester
for the whole run.

Spare cells
~~~~~~~~~~~

A RUN whose algorithm has at least one low-voltage pause treats the spare
cells more strictly, because a cell that fails only at a low supply is not
found again by a later test at nominal:

* In the first run, a spare row that fails in a column that the final
  allocation includes, or a spare I/O that fails, counts as a change of the
  loaded repair. Its array gets the retest even when the final allocation adds
  nothing.
* A spare that fails in both runs is retired in the image and becomes a fuse
  candidate, in use or not. FUSE_PROG writes a retire record for it.
* The retire record of a spare row names the failing column when the row
  failed in one main column only: ``addr[7]`` = 1 and ``addr[6:0]`` = that
  column. Such a row stays usable in an allocation whose excluded column
  (the spare I/O) is that column. ``addr[7]`` = 0 retires the row whole, as
  every retire record of earlier versions does.
* After the fuse load, the analysis and the online soft repair never use a
  retired spare, outside that one exception, although a test at nominal finds
  it clean.

A spare that fails in the first run only is a transient and changes nothing,
and it does not set the array's transient flag. The runs count a spare as
failing by the rules of `Analysis and repair model`_, so a first run that
records a spare row coarsely (a new excluded column, or an unrepairable run)
can retire a spare that failed in the kept run only.

The analysis takes the exception only while the fused column is the column
that the retire record names, because a column that is only a candidate may
never reach the fuses. The spare row is then an ordinary spare of the
allocation, and its image entry is valid and no longer retired, so a row map
that FUSE_PROG writes for it later clears the retire at the next power-on
(see `Fuses`_). A failing spare I/O is retired only when the kept repair
leaves it unused, because retiring a spare I/O that replaces a column would
take that column repair away. A cell of a spare I/O in use is covered by a
spare row of the kept repair, which the repeat-run rule judges as usual.
Retire candidates of earlier passes (a screen or a soft repair) stay
candidates when the analysis rewrites the entry.

Handshake errors
~~~~~~~~~~~~~~~~

RET_TIMEOUT bounds each wait for the synchronized acknowledge. There are four
errors:

=================== ===== ========================================================
Error               Cause When
=================== ===== ========================================================
rise timeout        1     the synchronized acknowledge is still low RET_TIMEOUT
                          cycles after ``o_ret_req`` rose
fall timeout        2     the synchronized acknowledge is still high RET_TIMEOUT
                          cycles after ``o_ret_req`` fell, or after the
                          synchronized ``i_pm_hold_req`` fell while the hold was
                          acknowledged
withdrawn           3     the synchronized acknowledge falls while ``o_ret_req``
                          is high
spurious            4     the synchronized acknowledge rises while ``o_ret_req``
                          and ``o_pm_hold_ack`` are low and the subsystem is not
                          settling
=================== ===== ========================================================

A wait of RET_TIMEOUT cycles that starts in cycle *S* ends with the error in
cycle *S* + RET_TIMEOUT, and an acknowledge that changes in that cycle is in
time. A wait outside a RUN compares its cycles with the register's present
value, so lowering RET_TIMEOUT below them ends the wait at once. A timeout is
reported once per wait, and a spurious acknowledge once per rise.

An error sets STATUS.RET_ERR and IRQ_STATUS bit 13 in the cycle after it is
detected, whatever the acknowledge does next, and writes the cause and an
array id to RET_STATUS. The id is the first array activated in the session in
progress, first run, retest or rerun, or 255 when no session is in progress.
A session is in progress from its first activation until its analysis writes
its first result, and from then on its results are written whole. An online
slice is not a session.

An error while a RUN is in progress, whatever its algorithm, stops the RUN:

* ``o_ret_req`` falls, and a request that was not yet acknowledged starts the
  settling time,
* the session in progress gives no results and changes no repair, and no
  later session, retest or rerun is run. An array that was waiting for its
  retest or rerun keeps the result entry it had before the RUN and its repair
  is unchanged,
* allocation over the results already written, the chain load and the chain
  check, which touch no array, run at once, and RUN_DONE is set at their end.

An error during the power-on flow does not stop it. Its array accesses wait
for the supply to be nominal, so the flow still leaves every word as it says.
The March engine issues no operation while the flag is set or the
synchronized acknowledge is high, and an operation it has issued waits, so
every operation reaches the macros once. A spurious acknowledge that is high
for *L* cycles at the pin makes the flow longer by at most *L* + 2 cycles.

Only array access and the ports' ``ready`` wait for the supply to be nominal
again, however long that takes. Outside a RUN an error changes nothing else.

Screening registers
~~~~~~~~~~~~~~~~~~~

======= ============== ========== ===================================================
Address Name           Reset      Fields
======= ============== ========== ===================================================
0x0A0   RET_PAUSE      0x00000190 [23:0] count, [25:24] prescale. Both builds.
0x0A1   RET_LEVEL      0          [1:0] retention level (field build)
0x0A2   RET_TIMEOUT    0x00010000 [23:0] cycles. A value below 64 reads back 64.
                                  Field build.
0x0A3   RET_STATUS     0x000000FF read-only, field build: [7:0] first array not
                                  screened, [10:8] cause of the last error, [16]
                                  ``o_ret_req``, [17] synchronized acknowledge,
                                  [18] not nominal, [19] ``o_pm_hold_ack``
======= ============== ========== ===================================================

A RUN copies RET_PAUSE, RET_LEVEL and RET_TIMEOUT in the cycle in which it is
accepted, as it copies ALGO, and the RUN with its retests and reruns uses the
copies to its end. A write to the three registers during a screen is stored
and reads back the new value, and it changes neither ``o_ret_level`` nor a
running pause or deadline. While BUSY is low the timeout copy follows
RET_TIMEOUT, so a wait outside a RUN uses the register's present value.
RET_STATUS keeps the cause and id of the last error until the next error.
Clearing STATUS.RET_ERR does not clear them. In the factory build the three
field registers are refused with ``err``.

Hold
~~~~

The chip's idle states lower the same supply, and the online engine must not
meet them in the middle of a slice. When the synchronized ``i_pm_hold_req``
rises, the subsystem

1. ends an online slice or migration as it does for a RUN (see `Offline
   commands during a slice`_): a slice restores its way and releases the lock,
   and a migration stops before its switch,
2. waits for a power-on flow or RUN in progress to end, since these access the
   arrays,
3. drops every port's ``ready`` and keeps the online engine idle,
4. raises ``o_pm_hold_ack`` in the next cycle in which no screen request is up,
   the synchronized acknowledge is low and the subsystem is not settling.

While the hold is acknowledged no array is accessed. A RUN accepted in that
time raises BUSY and waits for the hold to end, as it waits for a slice. A
RELOAD runs, but the ports stay down until the hold ends. FUSE_PROG and a
logic BIST session touch no array and are not held. When the synchronized
``i_pm_hold_req`` falls, the subsystem waits until the synchronized
acknowledge is low, then drops ``o_pm_hold_ack`` and brings the ports back
up in the next cycle. The online engine goes on with its next slice. If
``i_pm_hold_req`` falls before the hold was acknowledged, the subsystem stops
waiting, never raises ``o_pm_hold_ack`` and goes on as before, with a slice
that was ended counted as ended.

A hold is not a RUN. The arrays keep their words, so the ``ONL_INIT`` bits
are kept through it, and so they are while the supply is not nominal for any
other reason. A RELOAD or logic BIST session in progress touches no array,
so a hold can be acknowledged under it once no slice runs, and its end leaves
the ports down until the hold ends.

Resets and commands
~~~~~~~~~~~~~~~~~~~

``i_rst_n`` clears ``o_ret_req`` and ``o_pm_hold_ack`` from its first cycle.
The subsystem is then settling, so the power-on flow makes its first array
access only after the synchronized acknowledge has been low for RET_ACK_MAX
cycles, which adds about 70 cycles to the power-on count of the field build.
An acknowledge that rises while the subsystem is settling answers the request
that the reset dropped and is not an error. ``i_trst_n`` alone has no effect
on a screen or a hold.

A RUN with a low-voltage pause leaves the contents of every cache array
undefined, inside RANGE or not, and clears every ``ONL_INIT`` bit as any RUN
does. CTRL commands during a screen follow the rules of a RUN, and a screen
accepted during an online slice waits for the slice to end.

Where screening meets other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================================================== =========================================
Case                                                  Outcome
===================================================== =========================================
Write to RET_PAUSE, RET_LEVEL or RET_TIMEOUT during a stored and read back, used from the next
screen, in a pause or between a run and its retest    RUN
Read of any register during a pause                   answered as usual
``i_pm_hold_req`` during a RUN or the power-on flow   acknowledged after the RUN or flow ends
RUN while the hold is acknowledged                    accepted, BUSY rises, starts when the hold
                                                      ends
RELOAD while the hold is acknowledged                 runs, ports stay down until the hold ends
``i_pm_hold_req`` during an online slice              the slice ends as for a RUN, then the hold
                                                      is acknowledged
Error in the cycle a RUN is accepted                  the RUN is stopped before its first session
Error while a RUN waits for an online slice to end    the RUN is stopped before its first session.
                                                      Allocation and the chain load start when
                                                      the slice has ended.
Error while a RUN waits for the end of a hold         the RUN is stopped before its first session.
                                                      Allocation and the chain load run at once,
                                                      and the ports stay down until the hold ends.
``i_pm_hold_req`` during a RELOAD or logic BIST       acknowledged once no slice runs, the ports
session                                               stay down until the hold ends
``i_rst_n`` with ``o_ret_req`` high                   request dropped, settling, no array access
                                                      until the acknowledge has been low for
                                                      RET_ACK_MAX cycles
===================================================== =========================================

Signature unit
--------------

``cnm_lfsr`` and ``cnm_misr`` take any width *n* and polynomial. With stages
q1 to qn, the next q1 is the XOR of q\ *k* for every term x^k of the polynomial
(the constant term implied) and of input y0, and the next q\ *i* is
q(\ *i*-1) XOR y(\ *i*-1) for *i* = 2 to *n*. The LFSR has no inputs. At
width 4 with x^4 + x^3 + 1 and seed q1..q4 = 1000, the LFSR runs 1000, 0100,
0010, 1001, 1100, and so on through all 15 nonzero states, which is the worked
example of the Built-In Self-Test (BIST) overview, section 4.

TAP
---

The TAP follows IEEE 1149.1 with a 4-bit instruction register (captures
0001).

============ ====== ===================================================
Instruction  Code   Data register
============ ====== ===================================================
IDCODE       0001   32-bit IDCODE 0x10CB0001, selected after reset
REGACC       1000   48-bit register access
BYPASS       1111   1 bit, captures 0. Every other code also selects it.
============ ====== ===================================================

The register access data register shifts LSB first:

========= ========= ===========================================================
Bits      Field     Meaning
========= ========= ===========================================================
31:0      data      write data in, read data of the last access out
43:32     addr      register address
44        write     1 writes, 0 reads
45        done      out: the last access completed
46        busy      out: the last access is still in flight
47        err       out: the last access was refused or failed
========= ========= ===========================================================

Update-DR starts an access with the shifted ``addr``, ``write`` and ``data``,
unless the Capture-DR of the same scan showed ``busy``, in which case it is
ignored. A scan that saw ``busy`` can therefore be repeated without issuing
the access twice. Capture-DR loads the status and, when the last access is a
completed read, its data. ``addr`` and ``write`` capture 0, and ``data`` is
free otherwise. After ``trst_n`` and before the first access the status is
000. A TAP test therefore shifts the request in, goes through Run-Test/Idle
for at least 16 TCK cycles, and shifts again to collect the result. An
access is refused with ``err`` when the ``clk`` domain is in reset, or when
the register address is unknown. Writes to read-only registers are ignored
and are not errors.

APB4 slave
----------

The field build gives the board controller the registers through an AMBA APB4
slave on ``i_clk``. PADDR is a byte address and register *w* sits at
PADDR = 4\ *w*, so STATUS is at 0x008 and IRQ_STATUS at 0x080. The header
``sw/cnm_mbist_regs.h`` gives software the same map as byte offsets, and a
test in ``make test`` keeps it equal to ``cnm_pkg``.

A transfer is checked in its setup phase. One that passes is issued to the
register file, and PREADY stays low until the register file answers. With the
TAP idle a direct register takes exactly 3 wait states. With the TAP idle, an
APB write to a direct register is in force from the cycle before PREADY is
high, and a write to a unit block's register from the second cycle before it.
RESULT, IMAGE_LO, IMAGE_HI and the unit blocks take longer, and an access of
the TAP in progress adds the rest of that access, so a master must not count
on a number.

========================================== ========================================
Transfer                                   Outcome
========================================== ========================================
read of a known register                   PRDATA holds the register, PSLVERR 0
write with PSTRB 1111 and PPROT[0] = 1 to  written, PSLVERR 0
a known register
PADDR[1:0] not 00                          PSLVERR, nothing issued, no wait state
write with PSTRB other than 1111,          PSLVERR, nothing issued, no wait state
0000 included
write with PPROT[0] = 0 (unprivileged)     PSLVERR, nothing issued, no wait state
unknown register, or a field register in   PSLVERR
the factory build
ELEM\ *e* write while BUSY                 PSLVERR, nothing written
access that a unit block refuses           PSLVERR
========================================== ========================================

Reads are allowed at every PPROT value and ignore PSTRB. PPROT[1] (non-secure)
and PPROT[2] (instruction) are ignored, because the block has no secure or
instruction space. A partial write is refused rather than merged, because
several registers start commands or clear bits, and a read-modify-write there
would not be atomic. PRDATA is 0 in a write and in every transfer that ends
with PSLVERR.

The APB and the TAP share one register bus through a fixed-priority arbiter.
It carries one access at a time from start to answer, so every access is
atomic and sees a register either before or after another access, never in
between. When both are pending the order is free as seen at the ports, because
it depends on when the TCK crossing issues the TAP access. Inside the bus the
TAP wins when both are presented in the same cycle. For example, if the TAP
writes 5 to BUDGET while the APB reads BUDGET, the APB read returns either the
old value or 5, and it returns 5 when the two reach the arbiter together.

Interrupt
---------

``o_irq`` (field build) is a level. It is high exactly while
IRQ_STATUS AND IRQ_ENABLE is not zero. An event sets its IRQ_STATUS bit in the
cycle after it happens, whether or not the bit is enabled, and ``o_irq`` rises
in that same cycle when the bit is enabled. Writing 1 to an IRQ_STATUS bit
clears it. Unless another enabled bit is set, ``o_irq`` is then low by the
cycle in which the clearing APB transfer completes, and the same holds for
raising it by an IRQ_ENABLE write. An event in the same cycle as the clearing
write wins. ``o_irq`` is low in reset and after it until an enabled bit is
set.

==== ================= =========================================================
Bit  Name              Set when
==== ================= =========================================================
0    POWERON_DONE      the power-on flow ends (STATUS.POWERON_DONE rises)
1    RUN_DONE          a RUN or RELOAD ends
2    UNREPAIRABLE      an array is found unrepairable
3    CHAIN_ERR         a chain check fails
4    FUSE_DONE         fuse programming ends
5    FUSE_ERR          a fuse read-back differs
6    PORT_ERR          a tag or snoop-filter request has more than one strobe,
                       set two cycles after the request
7    CMD_ERR           a command is refused
8    ONL_REPAIR        an online soft repair is loaded
9    ONL_ERROR         the online engine writes a log entry
10   REC_TRIGGER       the recorder triggers
11   REC_FROZEN        the recorder freezes
12   LBIST_DONE        a logic BIST session ends (LBIST_STATUS.DONE rises)
13   RET_ERR           a supply handshake error (STATUS.RET_ERR rises)
==== ================= =========================================================

Bits 0 to 7 are set by the same events as the STATUS bits of the same name.
TRANSIENT and FUSE_FULL have no interrupt of their own. FUSE_FULL ends
programming, so FUSE_DONE is set with it.

Registers
---------

32-bit registers at word addresses. Writes to read-only fields are ignored.
The field build adds IRQ_STATUS, IRQ_ENABLE and the online and recorder
blocks. In the factory build these addresses are unknown and are refused with
``err``. The logic BIST block is in both builds.

======= =========== ====== ====================================================
Address Name        Reset  Fields
======= =========== ====== ====================================================
0x000   ID          fixed  0xC0A70100
0x001   CTRL        0      [0] RUN, [1] FUSE_PROG, [2] RELOAD, [3] LBIST.
                           Writing 1 starts the command. Reads 0.
0x002   STATUS      0      see below
0x003   BUDGET      16     [5:0] arrays per session. A field value of 0 reads
                           back 1, above 32 reads back 32.
0x004   ALGO        2      [2:0] algorithm code, [3] row-fast, [8:4] table
                           elements (1 to 16). A value above 16 reads back
                           16, and 0 is not allowed for ALGO 7.
0x005   BGSEL       1      [12:0] backgrounds, bit = code
0x006   RANGE       0xB300 [7:0] first array id, [15:8] last array id
0x007   POWERON     0      cycles of the last power-on flow (read-only)
0x008   FUSE        0      [7:0] slots used (the last non-blank slot plus
                           one, and after a FUSE_PROG every slot it tried),
                           [15:8] bad records (read-only)
0x009   SEL         0      [7:0] array id for RESULT and IMAGE, or 180 to
                           183 for a map word. RESULT reads 0 when SEL
                           is above 179, and IMAGE_LO and IMAGE_HI read
                           0 when it is above 183.
0x00A   RESULT      -      result entry of SEL (read-only)
0x00B   IMAGE_LO    -      image entry of SEL, bits 31:0 (read-only)
0x00C   IMAGE_HI    -      image entry of SEL, bits 63:32 (read-only)
0x00D   SPARE_MAP   0      maps of the spare arrays (read-only, see `Shared
                           spare arrays`_)
0x010+e ELEMe       0      table element *e* = 0 to 15, layout below
0x020   IRQ_STATUS  0      [13:0] interrupt status, write 1 to clear (field
                           build, see `Interrupt`_)
0x021   IRQ_ENABLE  0      [13:0] interrupt enable (field build)
0x040   online      -      online engine block, 0x040 to 0x05F (field build)
0x060   recorder    -      recorder block, 0x060 to 0x07F (field build)
0x080   logic BIST  -      logic BIST block, 0x080 to 0x09F (both builds, see
                           `Logic BIST`_)
0x0A0   screening   -      RET_PAUSE (both builds), RET_LEVEL, RET_TIMEOUT and
                           RET_STATUS (field build) at 0x0A0 to 0x0A3, see
                           `Low-voltage retention screening`_
======= =========== ====== ====================================================

An access to a unit block is passed to that unit with the word offset
(address bits 4:0), and the unit's read data and ``err`` are returned. Each
unit's section lists its registers. An offset that a unit does not list is
refused with ``err``.

STATUS bits. BUSY, FUNC_READY, POWERON_DONE and FUSE_BUSY show the present
state. The others are sticky and are cleared by writing 1. The sticky bits
that a command sets at its end, RUN_DONE and FUSE_DONE included, read 1
from the first cycle in which BUSY (or FUSE_BUSY) reads 0.

==== ================ =========================================================
Bit  Name             Set when
==== ================ =========================================================
0    BUSY             a power-on flow, run, reload or logic BIST session is
                      in progress
1    FUNC_READY       functional access is enabled: ``o_func_ready`` rises in
                      the cycle after this bit and falls with it
2    POWERON_DONE     the power-on flow has ended
3    RUN_DONE         a RUN or RELOAD command has ended
4    UNREPAIRABLE     an array was found unrepairable
5    TRANSIENT        an array was flagged transient
6    CHAIN_ERR        a chain check failed
7    FUSE_BUSY        fuse programming is in progress
8    FUSE_DONE        fuse programming has ended
9    FUSE_ERR         a fuse read-back differed
10   FUSE_FULL        no fuse slot was left
11   PORT_ERR         a tag or snoop-filter request had more than one strobe
12   CMD_ERR          a command was refused
13   IN_USE_UNREP     a pass ended with an array in use unrepairable
14   RET_ERR          a supply handshake error (field build)
==== ================ =========================================================

IN_USE_UNREP has no interrupt bit of its own.

Element layout (``march_elem_t``): [2:0] number of operations (1 to 6), [4:3]
direction (0 up, 1 down, 2 either), [5] pause, [17:6] operations, two bits
each with operation *i* at [7+2i:6+2i] (0 r0, 1 r1, 2 w0, 3 w1), [31:18] pause
length in cycles. In a pause element bit 6 marks a low-voltage pause (see
`Low-voltage retention screening`_), and the other operation bits are
ignored.

CTRL.RUN runs the algorithm of ALGO with the backgrounds of BGSEL over the
arrays RANGE first to last, in sessions at BUDGET, with the analysis and the
repeat-run rule. The ports are not ready from the command until the repair has
been reloaded and checked at its end. RUN_DONE is set at the end. The command
is refused with CMD_ERR while BUSY or FUSE_BUSY is set, or when first > last or
last > 179. CTRL.RELOAD loads and checks the chain only. CTRL.FUSE_PROG is
refused while BUSY or FUSE_BUSY is set.

In the field build a RUN or RELOAD that is accepted while the online engine is
in a slice does not stop the ports at once. BUSY rises as usual, but
FUNC_READY and the ports stay up until the engine has restored the way under
test and ended its slice, and only then does the operation start (see
`Offline commands during a slice`_). Without a slice the operation starts in
the same cycle as in the factory build.

A RUN takes ALGO (algorithm, row-fast choice and element count), BGSEL,
RANGE and BUDGET in the cycle in which it is accepted, and RANGE is checked
in that cycle too. The RUN keeps these values to its end, its retests and
reruns included, also when it first waits for an online slice to end. ALGO,
BGSEL, RANGE and BUDGET can be written while BUSY is set. The write is
stored, reads back the new value and is used from the next RUN. The element
table cannot change under a RUN at all. While BUSY is set, and in the cycles
between a RUN or RELOAD write and BUSY rising, a write to ELEM\ *e* is
refused with ``err`` and changes nothing. The table can be read at any time.
This holds in both builds.

Coherence-event recorder
------------------------

The recorder is part of the field build. Each bank presents at most one
coherence event per cycle on ``i_coh_evt[b]`` (``coh_evt_t``: ``valid``,
``kind[2:0]``, ``set[6:0]``, ``way[3:0]``, ``own[1:0]``), and the recorder
never stalls the cache controller. Selected events get sequence numbers, are
folded into a 32-bit signature and go through a 16-entry FIFO into a record
RAM of 1,024 records of 64 bits. When the FIFO cannot take an event, the event
is lost and the recorder writes a loss record in its place, so a reader can
always tell what is missing. A trigger and a freeze stop recording around an
interesting point, and software then reads the records through registers.

The unit is ``cnm_recorder``. Its ports are listed here for the unit
testbench. At the top level the event inputs are ``i_coh_evt`` and the
interrupts go to IRQ_STATUS bits REC_TRIGGER and REC_FROZEN.

=================== ====== ====================================================
Port                Dir    Description
=================== ====== ====================================================
``i_clk``           in     Cache clock
``i_rst_n``         in     Reset, active low, synchronous
``i_evt[b]``        in     Event of bank *b* (``coh_evt_t``)
``i_reg_req``       in     Register request (``reg_req_t``), word offset in
                           ``addr[4:0]``, higher address bits ignored
``o_reg_rsp``       out    Register response (``reg_rsp_t``)
``o_irq_trigger``   out    One-cycle pulse, the cycle after the trigger point
``o_irq_frozen``    out    One-cycle pulse, the cycle after the freeze cycle
=================== ====== ====================================================

Parameters ``EVT_BANKS`` (8), ``FIFO_DEPTH`` (16) and ``RAM_DEPTH`` (1,024)
set the sizes. Smaller values exist for formal proofs. Both depths must be
powers of two, and ``FIFO_DEPTH`` must be larger than ``EVT_BANKS``.
Everything below uses the full sizes.

Capture and numbering
~~~~~~~~~~~~~~~~~~~~~

Cycle *t* below is the cycle in which an event is on ``i_evt``. The event of
bank *b* is selected when ``valid`` is high, REC_CTRL.ENABLE is set, and it
passes every filter:

* bit ``kind`` of the kind mask is set,
* bit *b* of the bank mask is set,
* bit ``way`` of the way mask is set,
* (``set`` XOR REC_SET.VALUE) AND REC_SET.MASK is 0.

A selected event is captured unless the recorder has frozen, that is unless
*t* is the freeze cycle or later. Captured events receive consecutive 16-bit
sequence numbers in cycle order and, within a cycle, in bank order (bank 0
first). The first event captured after reset or RESTART gets 0, and the
numbers wrap from 65,535 to 0. Lost events use up their numbers like any
other captured event.

Queueing and loss
~~~~~~~~~~~~~~~~~

The events captured in cycle *t* are queued in cycle *t* + 1. The room in a
cycle is 16 minus the entries the FIFO holds at the start of that cycle, so a
record written in the same cycle does not free its slot until the next one.
Each cycle the FIFO fills its room in this order:

#. If a loss run is open and the room is at least 1, the loss record of the
   run takes the first slot, and the run is closed.
#. The captured events take the remaining slots in bank order.
#. If the room is 0 while a run is open, every captured event of the cycle
   joins that run. Otherwise the first event that does not fit opens a new
   run, and it and every later event of the cycle are lost.

So once a run is open, every event counts as lost until its loss record has
been queued, even if room appears in between. The loss record carries the
sequence number of the first lost event and the number of lost events. The
sequence numbers in the record RAM are therefore contiguous once each loss
record is expanded into its count. Because the FIFO writes a record every
cycle while it is not frozen, a run is closed in the cycle after it opens,
and its count is 1 to 8.

For example, with all eight banks sending every cycle and one free slot
(room 1) in cycle *q*, event 100 of bank 0 takes the slot and events 101 to
107 open a run. In cycle *q* + 1 the room is 1 again, the loss record
(first 101, count 7) takes it, and events 108 to 115 open the next run.

Each entry has a date. A normal record is dated to the cycle its event was
presented, and a loss record to the cycle after the last event of its run.
The delta of an entry is its date minus the date of the previous entry queued,
of either kind, saturating at 4,095. The first entry after reset or RESTART
has delta 0, and so does every entry after the first among those queued in one
cycle.

Writing records
~~~~~~~~~~~~~~~

In every cycle in which the FIFO holds an entry at its start and the recorder
is not frozen, the oldest entry is written as a record at RAM index WR_PTR,
and WR_PTR advances by one, from 1,023 to 0. An event captured in cycle *t*
into an empty FIFO is therefore written in cycle *t* + 2. Two cases stop the
write of a cycle even though an entry is waiting: the post-trigger count is
used up (see below), and a FREEZE command takes effect in that cycle. A write
at index 1,023 sets REC_STATUS.WRAPPED. The RAM is a ring, so after a wrap the
oldest records are overwritten.

==================== ========== ============================================
Bits                 Normal     Loss record
==================== ========== ============================================
15:0                 sequence   sequence number of the first lost event
27:16                delta      delta
31:28                0          0
39:32                0          count of lost events
43:40                0          0
45:44                ``own``    0
49:46                ``way``    0
56:50                ``set``    0
59:57                ``kind``   0
62:60                bank       0
63                   0          1
==================== ========== ============================================

Bits 62:44 of a normal record hold the event in the layout that REC_TRIG_VAL
and REC_TRIG_MSK use in their bits 18:0.

Signature
~~~~~~~~~

In every cycle in which at least one event is captured (lost events
included), the MISR of the signature unit folds one 32-bit word *w*. For each
captured event, a 20-bit value is formed with bit 19 set to 1 and bits 18:0
holding the event in the REC_TRIG_VAL layout (bank, kind, set, way, own). The
value is zero-extended to 32 bits and rotated left by 4 times the bank number,
and *w* is the XOR of these words over the cycle's captured events. Bit *i*
of *w* is MISR input y\ *i*, as in `Signature unit`_. The polynomial is
x^32 + x^22 + x^2 + x + 1 (0x8020_0003 in the tap form of ``cnm_misr``), the
start value after reset and RESTART is 0, and bit *i* of the MISR register is
stage q(\ *i* + 1). Cycles without a captured event leave the MISR unchanged.
Two runs that present the same events, grouped into cycles in the same way,
give the same MISR whatever idle cycles lie between the groups.

Trigger and freeze
~~~~~~~~~~~~~~~~~~

The trigger event is the first captured event, in sequence order, that matches
REC_TRIG_VAL under REC_TRIG_MSK (every bit set in the mask must equal the
value) while REC_CTRL.TRIG_EN is set in the cycle the event is presented.
Later matches are ignored until RESTART. The trigger record is the record of
that event, or the loss record of its run if the event was lost.

The trigger point is the first of these, after reset or RESTART and while the
recorder is not frozen:

* the cycle in which the trigger record is about to be written (it is the
  oldest entry, and no FREEZE command takes effect in that cycle),
* the cycle in which a TRIGGER command takes effect.

At the trigger point REC_STATUS.TRIGGERED is set, the recorder keeps the
number of pre-trigger records, min(PRE, records written so far), and takes
POST. It then writes POST more records, counting the trigger record as the
first, and freezes in the cycle in which it writes the last. With POST = 0 it
freezes at the trigger point and writes nothing in that cycle. PRE and POST
are read at the trigger point only.

A FREEZE command freezes the recorder in the cycle in which it takes effect,
and no record is written in that cycle. After the freeze cycle no record is
written, events are not captured, and the sequence number, the MISR and
REC_LOSS stay as they are. Entries still in the FIFO and an open loss run
are never written. REC_STATUS.FROZEN reads 1 from the cycle after the freeze
cycle. Only RESTART or reset leaves the frozen state.

Clearing REC_CTRL.ENABLE stops capture but not the FIFO: queued entries and a pending
loss record are still written, and they count towards POST.

Readout
~~~~~~~

While frozen, the readout window holds the last *W* records written, oldest
first. If the recorder triggered, *W* = min(pre-trigger records kept + records
written from the trigger point on, 1,024). Otherwise *W* = min(records
written, 1,024). The window entry *i* is the record at RAM index (WR_PTR - *W*
+ *i*) mod 1,024, so with a trigger record, entry number "pre-trigger records
kept" is the trigger record. REC_COUNT.WINDOW shows *W* at any time. RD_LO and
RD_HI return bits 31:0 and 63:32 of window entry RD_INDEX. They answer with
``err`` and data 0 when the recorder is not frozen or RD_INDEX is *W* or more.

For example, with PRE = 4 and POST = 3, after 10 records (indices 0 to 9) the
record at index 10 is the trigger record. The recorder writes indices 10, 11
and 12 and freezes. *W* = 4 + 3 = 7, and window entries 0 to 6 are indices 6
to 12.

Registers
~~~~~~~~~

The recorder answers the register addresses 0x060 to 0x07F itself. Every
access is acknowledged one cycle after the recorder sees the request, or two
cycles for RD_LO and RD_HI. A write takes effect in the cycle of its
acknowledge: filters and enables apply to events presented in that cycle and
later, and a TRIGGER or FREEZE command takes effect in that cycle. A read
returns the value in the cycle the request is seen. REC_SEQ and REC_MISR
return their value of the cycle before. Writes to read-only registers are
ignored. An unknown offset (0x0F to 0x1F) is answered with ``err``. No
access is acknowledged during reset.

======= ============ ========== =================================================
Address Name         Reset      Fields
======= ============ ========== =================================================
0x060   REC_CTRL     0          [0] ENABLE, [1] TRIG_EN, [4] TRIGGER, [5] FREEZE,
                                [6] RESTART. Bits 4 to 6 start the command when
                                written 1 and read 0.
0x061   REC_STATUS   0          [0] FROZEN, [1] TRIGGERED, [2] WRAPPED, [3] LOSS
                                (an event was lost), [25:16] WR_PTR (read-only)
0x062   REC_FILTER   0xFFFFFFFF [7:0] kind mask, [15:8] bank mask, [31:16] way
                                mask
0x063   REC_SET      0          [6:0] VALUE, [14:8] MASK
0x064   REC_TRIG_VAL 0          [1:0] own, [5:2] way, [12:6] set, [15:13] kind,
                                [18:16] bank
0x065   REC_TRIG_MSK 0          the same fields, 1 = compare this bit
0x066   REC_PRE      0          [9:0] pre-trigger records
0x067   REC_POST     0          [9:0] post-trigger records
0x068   REC_COUNT    0          [10:0] RECORDS written, saturating at 1,024,
                                [26:16] WINDOW *W* (read-only)
0x069   REC_LOSS     0          [15:0] lost events, saturating at 65,535
                                (read-only)
0x06A   REC_SEQ      0          [15:0] next sequence number (read-only)
0x06B   REC_MISR     0          signature (read-only)
0x06C   REC_RD_INDEX 0          [9:0] window entry for RD_LO and RD_HI
0x06D   REC_RD_LO    -          bits 31:0 of the window entry (read-only)
0x06E   REC_RD_HI    -          bits 63:32 of the window entry (read-only)
======= ============ ========== =================================================

RESTART clears the FIFO, the open loss run, the sequence number, the MISR,
WR_PTR, RECORDS, the window, REC_LOSS and the FROZEN, TRIGGERED, WRAPPED and
LOSS bits at the end of its acknowledge cycle, and re-arms the trigger. It
keeps the other registers and does not clear the RAM. The first event of the
new run is one presented in the cycle after the acknowledge. Reset does the
same and also returns every register to its reset value.

When several things happen in one cycle, the outcome is this.

====================================================== ==========================================
Case                                                   Outcome
====================================================== ==========================================
TRIGGER command while the trigger record is the oldest one trigger point, the same in both cases
entry
FREEZE command while the trigger record is the oldest  freeze, nothing written, not triggered
entry
TRIGGER and FREEZE in one REC_CTRL write               trigger point and freeze in that cycle,
                                                       *W* = pre-trigger records kept
RESTART with TRIGGER or FREEZE in one write            RESTART alone, ENABLE and TRIG_EN take
                                                       the written values
Trigger point with POST = 0                            freeze at once, nothing written, both
                                                       interrupts in the next cycle
Last post-trigger record written at index 1,023        written, WRAPPED and FROZEN set, WR_PTR 0,
                                                       the window ends at index 1,023
Trigger event lost                                     its loss record is the trigger record
Loss run open at the freeze                            its loss record is never written,
                                                       REC_LOSS counts its events
Events presented in the freeze cycle                   not captured, no sequence number or MISR
TRIGGER or FREEZE while frozen, TRIGGER after the      ignored, no interrupt
trigger point
Filter, SET or ENABLE write in the cycle of an event   the new value applies to that event
RD_LO or RD_HI read while not frozen                   ``err``, data 0
====================================================== ==========================================

Sizes. The sequence number has 16 bits and wraps, the delta has 12 bits and
saturates, REC_LOSS has 16 bits and saturates, and WR_PTR, PRE and POST have
10 bits. The record RAM is four 256 x 64 macros behind the RAM wrapper.

Logic BIST
----------

Both builds test the cache controller's logic with a STUMPS self-test. The
controller's team stitches its flops into 32 scan paths of at most 1,024 flops
each and clocks the whole controller through one root clock gate whose enable
we drive. A pseudo-random pattern generator (PRPG) fills the paths through a
phase shifter, the controller captures its own response with one or two clock
pulses, and the responses are shifted out into a 32-bit MISR while the next
pattern shifts in. After the last pattern the signature is compared with an
expected value that the integrator takes from a fault-free simulation of the
controller's netlist. A session is an offline command like RUN. It starts with
CTRL.LBIST, through the TAP or the APB, or at power-on when the
``i_lbist_on_reset`` strap is set.

Ports
~~~~~

Every output below comes from a flop and every input goes into one.

======================== ====== =================================================
Port                     Dir    Description
======================== ====== =================================================
``o_cc_test_mode``       out    A session is testing the controller. The
                                controller uses it to hold its own X sources
                                (host-side inputs, non-scan state) at constants.
``o_cc_clk_en``          out    Enable of the controller's root clock gate. 1
                                whenever no session runs.
``o_cc_scan_en``         out    Scan enable of every path. It changes only while
                                the controller's clock is stopped.
``o_cc_tp_en``           out    Control points active
``o_cc_scan_in[31:0]``   out    Scan input of path *c* at bit *c*
``i_cc_scan_out[31:0]``  in     Scan output of path *c* at bit *c*
``o_cc_rst``             out    Synchronous reset of the controller, active high
``i_lbist_on_reset``     in     Strap, sampled with ``i_bist_on_reset``. 1 runs a
                                session in the power-on flow.
======================== ====== =================================================

The root gate latches its enable while ``i_clk`` is low. The controller's
clock therefore has a rising edge at the end of cycle *t* exactly when
``o_cc_clk_en`` is 1 in cycle *t*. At that edge the controller samples
``o_cc_scan_en``, ``o_cc_scan_in``, ``o_cc_tp_en``, ``o_cc_test_mode`` and
``o_cc_rst`` as they are in cycle *t*, and we sample ``i_cc_scan_out``. An
edge with ``o_cc_scan_en`` at 1 is a shift edge, and one with ``o_cc_scan_en``
at 0 and ``o_cc_test_mode`` at 1 is a capture edge. Scan enable only changes
at the start of a dead gap (below), so the controller may time it as a
multicycle path of at least two cycles.

Outside a session the outputs hold their idle values: ``o_cc_clk_en`` 1,
``o_cc_test_mode``, ``o_cc_scan_en`` and ``o_cc_tp_en`` 0, and ``o_cc_rst`` 0
except in the reset pulses described below. ``o_cc_scan_in`` is 0 after reset
and keeps its last value after a session.

Test-point cells
~~~~~~~~~~~~~~~~

Two cells are supplied for the controller's netlist, a control point and an
observation point. Each holds one flop, which is stitched into a scan path of
the controller.

The control point ``cnm_tp_ctrl`` has the parameter ``OR_TYPE`` (default 1).

=============== ====== ======================================================
Port            Dir    Description
=============== ====== ======================================================
``i_clk``       in     Controller clock
``i_scan_en``   in     Scan enable
``i_scan_in``   in     Scan input
``o_scan_out``  out    Scan output
``i_tp_en``     in     Control points active (``o_cc_tp_en``)
``i_net``       in     Functional net into the point
``o_net``       out    Net out of the point
=============== ====== ======================================================

Its flop takes ``i_scan_in`` at an ``i_clk`` edge with ``i_scan_en`` high and
holds otherwise, ``o_scan_out`` is the flop, and ``o_net`` is ``i_net`` OR
(``i_tp_en`` AND flop) with ``OR_TYPE`` 1 and ``i_net`` AND NOT (``i_tp_en``
AND flop) with ``OR_TYPE`` 0.

The observation point ``cnm_tp_obs`` has the parameter ``WIDTH`` (1 to 8,
default 8).

======================= ====== ==============================================
Port                    Dir    Description
======================= ====== ==============================================
``i_clk``               in     Controller clock
``i_scan_en``           in     Scan enable
``i_scan_in``           in     Scan input
``o_scan_out``          out    Scan output
``i_nets[WIDTH-1:0]``   in     Observed nets
======================= ====== ==============================================

Its flop takes ``i_scan_in`` at an ``i_clk`` edge with ``i_scan_en`` high and
otherwise the XOR of ``i_nets``, and ``o_scan_out`` is the flop.

Settings and registers
~~~~~~~~~~~~~~~~~~~~~~

The block sits at word addresses 0x080 to 0x09F in both builds. An offset that
is not listed is refused with ``err``. Writes to SIG1, SIG2 and LBIST_STATUS
are ignored. The reset values are parameters of the top modules (next
section).

======= ================ ============ ===============================================
Address Name             Reset        Fields
======= ================ ============ ===============================================
0x080   LBIST_CTRL       parameters   [1:0] CAPTURES, 1 or 2 capture pulses. [2]
                                      TP_EN, control points active. [3] REPEAT,
                                      run again after a wrong signature. [5:4] DIV,
                                      a shift pulse every 1, 2, 4 or 8 cycles for
                                      codes 0 to 3. [11:8] DEAD, dead cycles, 1 to
                                      15. [23:16] RST_LEN, controller reset cycles,
                                      2 to 255. Other bits read 0.
0x081   LBIST_SHIFT      parameter    [10:0] SHIFT, 1 to 1,024, at least the longest
                                      scan path. Other bits read 0.
0x082   LBIST_PATTERNS   parameter    [15:0] PATTERNS, 1 to 65,535. Other bits
                                      read 0.
0x083   LBIST_SEED       parameter    PRPG seed, nonzero
0x084   LBIST_MASK       parameter    bit *c* masks path *c* out of the signature
0x085   LBIST_EXPECT     parameter    expected signature
0x086   SIG1             0            signature of the first run (read-only)
0x087   SIG2             0            signature of the second run, 0 without one
                                      (read-only)
0x088   LBIST_STATUS     0            read-only: [0] BUSY, [1] DONE, [2] PASS, [3]
                                      FAIL, [4] HARD, [5] UNSTABLE, [6] REPEATED,
                                      [7] POWERON
======= ================ ============ ===============================================

The settings registers store what is written, so a refused value reads back
as written. A session copies the six settings registers (LBIST_CTRL up to
and including LBIST_EXPECT) in the cycle in which it is accepted and uses the
copy to its end, its second run included. A write
during a session is stored and used from the next session, so it changes
neither the signature nor the length of the running one.

A session command is refused with STATUS.CMD_ERR (and interrupt bit 7 in the
field build) when STATUS.BUSY or STATUS.FUSE_BUSY is set, or when the settings
fail a check: SEED 0, SHIFT 0 or above 1,024, PATTERNS 0, DEAD 0, CAPTURES 0
or 3, or RST_LEN below 2. A refused command changes no LBIST register. A CTRL
write that sets LBIST together with RUN or RELOAD starts the RUN or RELOAD by
its rules and refuses the session with CMD_ERR. With FUSE_PROG, the session is
taken by its rules and FUSE_PROG is refused.

LBIST_STATUS.BUSY is set from acceptance until the session ends. DONE, PASS,
FAIL, HARD, UNSTABLE, REPEATED and POWERON describe the last session that
ended. They are cleared when a session is accepted, and SIG1 and SIG2 are
cleared with them, so all of them read 0 while BUSY is set. A reset clears
them too.

Power-on settings
~~~~~~~~~~~~~~~~~

Both top modules take the reset values of the settings as parameters, which
the integrator sets from the controller's netlist. The power-on session runs
with exactly these values. Elaboration fails when a parameter breaks a limit
of the command checks above, so the power-on session is never refused.

=================== ============= ============================================
Parameter           Default       Register field
=================== ============= ============================================
``LBIST_SEED``      0x00000001    LBIST_SEED
``LBIST_PATTERNS``  256           LBIST_PATTERNS
``LBIST_SHIFT``     1024          LBIST_SHIFT
``LBIST_DIV``       1             LBIST_CTRL.DIV, given as 1, 2, 4 or 8
``LBIST_DEAD``      4             LBIST_CTRL.DEAD
``LBIST_CAPTURES``  1             LBIST_CTRL.CAPTURES
``LBIST_RST_LEN``   16            LBIST_CTRL.RST_LEN
``LBIST_TP_EN``     1             LBIST_CTRL.TP_EN
``LBIST_REPEAT``    1             LBIST_CTRL.REPEAT
``LBIST_MASK``      0x00000000    LBIST_MASK
``LBIST_EXPECT``    0x00000000    LBIST_EXPECT
=================== ============= ============================================

Patterns and signature
~~~~~~~~~~~~~~~~~~~~~~

The PRPG and the MISR are the signature unit's LFSR and MISR at 32 bits with
x^32 + x^22 + x^2 + x + 1 (``LBIST_POLY`` = 0x80200003). Bit *i* of a register
is stage q(*i*\ +1). With state *S*, one PRPG step gives
``{S[30:0], ^(S & LBIST_POLY)}`` and one MISR step with input *y* gives
``{M[30:0], ^(M & LBIST_POLY)} ^ y``. Bit *c* of *y* comes from path *c*.

Path *c* of the phase shifter takes the XOR of the three PRPG bits
``LBIST_PS_TAPS[c][0]``, ``[1]`` and ``[2]`` of package ``cnm_lbist_pkg``.
That package is written by ``scripts/gen_lbist_taps.py``, which also checks
that the streams of any two paths are at least 2^24 steps apart in the PRPG's
sequence, so no two paths receive the same bits within a session of up to
about 16 million shift pulses.

Three registers sit at the boundary: ``prpg``, ``scan_in`` (which drives
``o_cc_scan_in``) and ``scan_out`` (which samples ``i_cc_scan_out``). All three
and the MISR change only at shift edges. At each shift edge:

* ``scan_in[c]`` takes the phase shifter's bit *c* of ``prpg``,
* ``prpg`` takes one step,
* ``scan_out[c]`` takes ``i_cc_scan_out[c]``,
* the MISR takes one step with ``y = scan_out & ~MASK``, using ``scan_out`` as
  it was before the edge, except during the first load of a run.

A run has PATTERNS + 1 loads of N = SHIFT + 2 shift pulses each. The first
load fills the paths with the first pattern and is not compacted, because the
paths still hold functional state. Each later load shifts the previous
pattern's response into the MISR while it shifts in the next pattern, and the
last one (the final unload) only shifts the response out. With path *c* of
length *L*, flop *k* of it (flop 0 at the scan input) holds after a load the
``scan_in[c]`` value of the pulse 1 + *k* pulses before the load's last pulse.
The MISR sees, in each compacted load, first one bit that was in flop *L* - 1
one pulse before that load began, then the *L* captured bits from flop *L* - 1
down to flop 0, then N - *L* - 1 bits of the pattern being loaded. A path
shorter than SHIFT simply sees more of its new pattern. A reference model
therefore only needs to shift bit by bit as above.

A run starts with ``prpg`` = SEED and the MISR at 0. Its signature is the
MISR after the last pulse of its final unload. The PRPG runs on from the
first load to the final unload without a reload, so the pattern of load *p*
begins at step *p* x N of the sequence.

Session sequence
~~~~~~~~~~~~~~~~

Cycle 0 of a session is the first cycle in which ``o_func_ready`` is low for
it. A power-on session has no such cycle, and its cycle 0 is the cycle before
``o_cc_test_mode`` rises. In cycle 0 nothing changes at the controller ports, and from cycle 1 the
controller sees this sequence of phases, each taking its cycles in order:

============================= ============= ========= ========= ==============
Phase                         Cycles        clk_en    scan_en   test_mode
============================= ============= ========= ========= ==============
entry gap                     DEAD          0         1         1
load *p* (first load, *p* 0)  N x DIV       shift     1         1
dead gap before capture       DEAD          0         0         1
capture                       CAPTURES      1         0         1
dead gap after capture        DEAD          0         1         1
final unload                  N x DIV       shift     1         1
end gap                       DEAD          0         0         1
check                         1             0         0         1
============================= ============= ========= ========= ==============

The load, the capture and the two dead gaps around the capture repeat for
each of the PATTERNS patterns before the final unload. In a load, ``o_cc_clk_en`` is 1 in
the last cycle of every group of DIV cycles and 0 in the others, so a load has
exactly N shift edges, the first one at the end of its DIV-th cycle. Two
capture pulses are consecutive, so the second is at speed and launches from
the first (launch on capture). ``o_cc_tp_en`` equals TP_EN in every cycle in
which ``o_cc_test_mode`` is 1. A run therefore takes

    T_run = (PATTERNS + 1) x N x DIV + PATTERNS x (2 x DEAD + CAPTURES) + 2 x DEAD + 1

cycles, cycles 1 to T_run. In the check cycle the run's signature is compared
with EXPECT. When they differ and REPEAT is set and this was the first run, a
second run follows at once from SEED with a cleared MISR, in cycles T_run + 1
to 2 x T_run. Otherwise the reset pulse follows. With R runs the reset pulse
takes cycles R x T_run + 1 to R x T_run + RST_LEN. In them ``o_cc_rst`` and
``o_cc_clk_en`` are 1 and ``o_cc_test_mode``, ``o_cc_scan_en`` and
``o_cc_tp_en`` are 0, so all three fall and ``o_cc_rst`` rises on one edge.
STATUS.BUSY and LBIST_STATUS.BUSY fall, and the results are set, in cycle
R x T_run + RST_LEN + 1. ``o_func_ready`` and the ports' ``ready`` rise in
cycle R x T_run + RST_LEN + 2. An accepted session started without an online
slice therefore holds ``o_func_ready`` low for exactly R x T_run + RST_LEN + 2
cycles. For example, with SHIFT 40, PATTERNS 100, DIV 1, DEAD 2 and CAPTURES
1, N is 42, T_run is 101 x 42 + 100 x 5 + 5 = 4,747 cycles, and with RST_LEN 4
and one run ``o_func_ready`` is low for 4,753 cycles.

Results
~~~~~~~

======================================= ==========================================
First run                               Result bits
======================================= ==========================================
signature equals EXPECT                 PASS
signature differs, REPEAT clear         FAIL
signature differs, REPEAT set, second   FAIL, REPEATED, HARD
run gives the same signature
signature differs, REPEAT set, second   FAIL, REPEATED, UNSTABLE
run gives another signature
======================================= ==========================================

The same wrong signature twice points to a deterministic defect of the
controller. A different second signature points to an X that reaches an
unmasked path or to a timing fault. A second run that gives EXPECT is an
unstable result too. DONE is set with every result, and POWERON when the
session was the power-on one. In the field build interrupt bit 12
(LBIST_DONE) is set in the same cycle as DONE.

X sources and the rest of the subsystem
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller's requests during a session are scan data, and its own inputs
must be constants. From cycle 0 of a session until the cycle in which its
results are set, that cycle included (cycle R x T_run + RST_LEN + 1):

* every bank port is not ready and takes no request, and from cycle 1 it
  returns all-zero read data on every port, so the controller sees constants
  from the arrays (a read taken in the cycle before cycle 0 returns its data
  in cycle 0 as usual),
* in the field build the online engine ignores ``i_lock_gnt`` (a grant is
  taken as 0) and the recorder ignores ``i_coh_evt`` (no record, no sequence
  number, no loss, no signature step, no trigger),
* the March engine, the analysis, the repair chain and the fuse controller
  are idle, and the online engine starts no slice.

A path that captures an X source the controller cannot hold must be masked
with MASK, because an X that reaches the MISR makes the signature unknown. The
first load is never compacted for the same reason.

Software must flush the cache and hand the host's lines back before a field
session, because the controller's state is lost. The design does not check
this.

Where a session meets other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================================== ============================================
Case                                                Outcome
=================================================== ============================================
CTRL.LBIST while BUSY (power-on flow, RUN, RELOAD,  refused with CMD_ERR, nothing changes
another session) or FUSE_BUSY
CTRL.RUN, RELOAD or FUSE_PROG during a session      refused with CMD_ERR, the session goes on
CTRL.LBIST during an online slice (field build)     accepted, BUSY rises, the ports stay ready
                                                    until the engine has ended the slice as for a
                                                    RUN (`Offline commands during a slice`_),
                                                    and cycle 0 of the session is the cycle after
                                                    ONL_STATUS bit 11 falls
CTRL.LBIST during an online soft repair             accepted, the repair runs to its end first,
                                                    as for a RUN
LBIST register write during a session               stored, used from the next session
Register reads during a session                     served as usual, both builds
``i_rst_n`` low in any phase of a session           the session ends, see below
``i_trst_n`` low during a session                   no effect on the session. A TAP access
                                                    in flight follows `Resets of one domain`_.
``i_lbist_on_reset`` 1, ``i_bist_on_reset`` 0       fuse load, session, initialization sweep,
                                                    chain load
``i_lbist_on_reset`` 1, ``i_bist_on_reset`` 1       fuse load, session, March C- with the
                                                    analysis, chain load
``i_lbist_on_reset`` 0                              no session, as before
Power-on session that fails                         the result stays in LBIST_STATUS with
                                                    POWERON and the flow goes on
=================================================== ============================================

Reset
~~~~~

``o_cc_rst`` is 1 from the first edge at which ``i_rst_n`` is sampled low
until RST_LEN cycles after ``i_rst_n`` rises, with RST_LEN at its reset value:
in cycles 0 to RST_LEN - 1, where cycle 0 is the first cycle with ``i_rst_n``
high, it is 1, and from cycle RST_LEN it is 0. Every ``i_rst_n`` reset therefore
resets the controller, session or not, and the bank ports stay not ready
until the power-on flow ends anyway. From the same first reset edge the
other controller outputs take their idle values, so a reset in any phase of a
session (shift, dead gap, capture, final unload, check, second run or reset
pulse) stops the controller's test at once. The session leaves no result, and
LBIST_STATUS reads 0 after the reset. The scan-enable change on that reset edge
is not timed, and need not be, because the controller is in reset.

Where requests meet
-------------------

===================================================== =========================================
Case                                                  Outcome
===================================================== =========================================
Port request while ``ready`` is low                   not taken, no effect
Tag or snoop-filter request with two or more strobes  nothing written, no read data, PORT_ERR
Two ways of one data port in one cycle                cannot be expressed, one way per request
Read and write of one word in consecutive cycles      the read returns the value before or after
                                                      the write in request order
TAP access while ``clk`` is in reset                  refused with ``err``, nothing issued
TAP Update-DR while the previous access is in flight  ignored
TAP reset while its access is in flight in ``clk``    dropped if not yet issued, otherwise it
                                                      completes and its result is discarded
RUN, RELOAD or FUSE_PROG while busy                   refused, CMD_ERR
RUN with RELOAD in one CTRL write                     the RUN runs by its rules, the RELOAD is
                                                      dropped without CMD_ERR
FUSE_PROG with RUN or RELOAD in one CTRL write        FUSE_PROG is refused with CMD_ERR, and the
                                                      other command runs by its rules
RUN or RELOAD while an online slice runs              accepted as usual, BUSY rises, the ports
                                                      stay ready until the engine has ended the
                                                      slice (see `Offline commands during a
                                                      slice`_)
FUSE_PROG while an online soft repair holds the       accepted, programming starts after the
repair image                                          repair (see Online test, `Soft repair and
                                                      fuse programming`_)
Register write to STATUS sticky bit while it is set   the write of 1 clears it; an event in the
again in the same cycle                               same cycle wins and keeps it set
TAP and APB accesses pending at once                  carried out one after the other, each
                                                      atomic, order free
TAP and APB accesses presented to the register bus    the TAP access first, the APB access
in the same cycle                                     directly after it
APB transfer while ``clk`` is in reset                PREADY low until the reset ends, then
                                                      PSLVERR, nothing issued
ELEM\ *e* write while BUSY                            refused with ``err`` or PSLVERR, the table
                                                      is unchanged
ALGO, BGSEL, RANGE or BUDGET write while BUSY         stored, used from the next RUN. The
                                                      running RUN keeps the values it took
                                                      when it was accepted.
IRQ_STATUS write of 1 to a bit whose event comes in   the event wins and the bit stays set
the same cycle
===================================================== =========================================

Resets of one domain
--------------------

``i_rst_n`` alone. Every ``clk`` state is reset, the ports drop ``ready`` in the
first cycle of reset and the power-on flow starts again when ``i_rst_n``
rises. An eFuse program in flight is abandoned, leaving at most one unsealed
record. The TAP keeps its state. TAP accesses during the reset and until the
``clk`` side has left it are refused with ``err``. The first TAP access whose
Update-DR comes after the reset has ended is carried out.

In the field build the APB slave is part of the ``clk`` domain. It holds
PREADY low while ``i_rst_n`` is low, so no transfer is accepted then. A
transfer that was in its access phase when the reset began, or whose setup
phase fell in the reset, completes with PSLVERR in the first cycles after the
reset and is not issued. A write that the register file had taken before the
reset is undone by the reset. A transfer whose setup phase is in the first
cycle after ``i_rst_n`` rises, or later, is carried out. ``o_irq`` is low
during the reset, IRQ_ENABLE and IRQ_STATUS are cleared, and the online
engine and the recorder are reset with their register blocks.

In both builds ``o_cc_rst`` resets the cache controller along with the
``clk`` domain, and a logic BIST session in progress ends (see `Logic BIST`_).

``i_trst_n`` alone. The TAP controller goes to Test-Logic-Reset with IDCODE
selected, without needing TCK. A register access that has not yet been issued
on ``clk`` is dropped. The ``clk`` domain and the ports are not affected, and
APB transfers go on as before.

Online test
-----------

In the field build the online engine tests the data arrays while the cache
runs. It tests one array at a time, and the array under test is called the
slice: one way of one bank. Tag and snoop-filter arrays are tested offline
only. The engine reaches the array through the bank's data port, in cycles
the controller leaves idle or, after a wait, in one stolen cycle, so the cache
keeps its contents and keeps running. The engine works only while the ports
are functional, from ``o_func_ready`` on. The cycles between the engine's
operations are free. Only the delay it adds to functional requests is
bounded.

Slice selection
~~~~~~~~~~~~~~~

The engine scans the array ids 0 to 127 (``bank*16 + way``) upwards and
wraps around, one id per cycle, and stops on an id whose bit is set in
``ONL_MASK``. When ``ONL_INTERVAL`` cycles have passed since the previous
slice ended (or since ``ONL_CTRL.EN`` was set), it takes that array and moves
the scan on by one. An array that is not initialized is skipped with a
``NOT_INIT`` log entry, and the skip counts as a slice start for the interval.
With no bit set in the mask the engine stays idle.

An array counts as initialized when every word holds data that was written to
it. All 128 arrays become initialized when the power-on flow ends, because
the flow writes every word. A later CTRL.RUN clears every bit, in the cycle
after FUNC_READY falls. Software sets bits again through ``ONL_INIT`` once it
has rewritten a way. Writing ``ONL_INIT`` in that cycle is not useful, since
the RUN wins. A CTRL.RELOAD and a logic BIST session keep the contents (see
`Bank ports`_), so both leave every bit as it is.

Transparent algorithms
~~~~~~~~~~~~~~~~~~~~~~

A slice runs the transparent form of the algorithm in ``ONL_CTRL.ALG``. The
initial write element is dropped, and every operation reads or writes the
word's own content *x* or its inverse. Either-direction elements run
upwards.

=========== ================================================== ====== ======
ALG         Transparent elements                               Reads  Writes
=========== ================================================== ====== ======
0 MATS+     ⇑(rx,w~x) ⇓(r~x,wx)                                2      2
1 March X   ⇑(rx,w~x) ⇓(r~x,wx) ⇑(rx)                          3      2
2 March C-  ⇑(rx,w~x) ⇑(r~x,wx) ⇓(rx,w~x) ⇓(r~x,wx) ⇑(rx)      5      4
3 March B   ⇑(rx,w~x,r~x,wx,rx,w~x) ⇑(r~x,wx,w~x)              6      10
            ⇓(r~x,wx,w~x,wx) ⇓(rx,w~x,wx)
=========== ================================================== ====== ======

Reads and writes are counted per word. Every element starts with a read, and
that first read gives the true word *x*, which the engine holds for the
element's writes.

Passes of a run
~~~~~~~~~~~~~~~

A run is a prediction pass followed by a test pass.

1. The prediction pass issues the reads of the algorithm in order, without
   writing, and folds each word read into the prediction MISR. The first
   read of every word also stores the word's 8-bit hash in the hash RAM.
2. The test pass runs the algorithm. Each read is XORed with its expected
   polarity (all ones for r~x), folded into the test MISR and checked against
   the stored hash. The first word whose hash differs is the located address.
   Each write is read back at once, and the read-back is not compacted.
3. The two signatures are compared.

A clean run of a slice therefore takes 2R + 2W engine operations per word
(R reads and W writes from the table above). For March C- on a 512-word
array this is 18 x 512 = 9,216 operations.

Both MISRs are ``cnm_misr`` of width 32 with the polynomial of tap form
0x80200003 and seed 0, stepped once per compacted read. Fold bit *i* of the
MISR input is the XOR of word bits *j* with *j* mod 32 = *i*, and of word bit
32(*i* mod 4) + (*i* + 1) mod 32. Hash bit *i* is the XOR of word bits *j*
with *j* mod 8 = *i*, and of word bit 8\ *i* + (*i* + 1) mod 8. Each output
bit thus takes an odd number of data bits (5 and 17).

A read-back that differs from the word written stops the test pass at once.
The engine pins the true word it holds (see `Rules at the data port`_), the
address becomes the located address, and the inverted words are restored
before the engine goes on.

Runs of a slice
~~~~~~~~~~~~~~~

============================================ =====================================
Result of the run                            Next step
============================================ =====================================
Main run, signatures equal, nothing located  Slice ends, no log entry
Main run, located address                    Retest of that address
Main run, signatures differ, nothing located Locating rerun (a second main run)
Locating rerun, located address              Retest of that address
Locating rerun, nothing located              ``UNLOCATED`` logged, slice ends
Retest, same nonzero difference twice        Soft repair of the address
Retest, any other pair of differences        ``TRANSIENT`` logged, slice ends
============================================ =====================================

The retest runs the slice twice more with compaction restricted to the
located address: the prediction pass reads only that word, and the test pass
runs over the whole way but folds only reads of that word. The difference of
a run is the XOR of its two signatures. A pinned word is written back in true
polarity at the start of each retest run, and its prediction uses the pinned
value. Read-back mismatches in a retest do not stop the pass.

Soft repair
~~~~~~~~~~~

A hard address *a* of array *id* is repaired as follows.

1. The engine reads the image entry of *id*. The read takes the repair image
   for the repair, and waits while fuse programming is busy (see `Soft repair
   and fuse programming`_).
2. It takes the way lock if it does not hold it yet. This request is subject
   to the lock timeout like any other.
3. The row's current spare is the valid, not retired entry for row *a*, if
   any. A free spare is neither valid nor retired and has not failed step 6
   in this repair. The lowest free spare is taken.
4. Unless the true word is pinned already, it reads word *a* and pins it.
   Functional reads of *a* are served from the pinned word from then on.
5. It loads the collar in one cycle (``o_entry_load``): the new spare is set
   to row *a*, and the row's current spare, if any, is cleared. After a
   failed spare the current spare is the spare that failed.
6. Three cycles later it writes ~x to *a*, reads it back, writes *x* and
   reads it back, all through the new remap. The second write leaves the
   true word in the spare row.
7. If both read-backs match, it writes the image entry back (below),
   releases the pinned word, pulses the repair interrupt and logs
   ``REPAIRED``. If one differs, the spare has failed and the engine goes
   back to step 3.

Image entry after a repair:

============================== ===============================================
Entry                          New value
============================== ===============================================
new spare                      valid, row *a*, not fused, fuse candidate
row's old spare                retired and fuse candidate, so the next fuse
                               programming writes a retire record. Its valid,
                               row and fused bits are kept.
each spare that failed step 6  retired and fuse candidate
============================== ===============================================

With no free spare at step 3 the repair gives up and ends in this order:

1. If a spare was loaded at step 5, one more entry load puts the collar back.
   A row that was on a spare gets that spare set to row *a* again, and the
   last spare tried is cleared in the same load. For a row that was not on a
   spare the load only clears the last spare tried (``clear_spare`` equal to
   ``spare``, see `Entry load (field build)`_).
2. The image entry is written with each spare that failed step 6 retired and
   marked as a fuse candidate. Everything else, the row's old spare
   included, is written back unchanged. With no spare tried the entry is
   written back as it was read.
3. ``UNREPAIRABLE`` is logged, which pulses the error event.

Either way the collar ends as the image says: spare entry *i* is valid
exactly when the image has ``spare[i].valid`` 1 and ``retired[i]`` 0, and then
holds ``spare[i].row``. A collar entry cleared by a load reads retired 0
until the next chain load, which the remap does not use. Every functional
request taken in the cycle the ``REPAIRED`` or ``UNREPAIRABLE`` entry is
written, or later, uses the final entries. The interrupt status bits follow
the timing of `Log and interrupts`_.

For example, row 7 of array 51 is not on a spare, spares 1 and 3 are free,
and both fail step 6. The collar sees three loads: spare 1 set to row 7, spare
3 set to row 7 with spare 1 cleared, and spare 3 cleared alone. The image
entry then has ``retired[1]``, ``retired[3]``, ``spare[1].cand`` and
``spare[3].cand`` set, row 7 reads main row 7, and the log holds
``UNREPAIRABLE`` for array 51, address 7. Had row 7 been on spare 0, the last
load would set spare 0 to row 7 and clear spare 3, and spare 0 would stay
valid and not retired in the image.

Soft repair and fuse programming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A soft repair and fuse programming both rewrite image entries, so the image
has one of them as its writer at a time. The soft repair holds the image from
the cycle in which its read at step 1 is granted to the cycle in which its
last image write is granted. That write comes two cycles before the
``REPAIRED`` or ``UNREPAIRABLE`` entry is written, or, after a lock timeout,
a few cycles after the ``LOCK_TIMEOUT`` entry, and it then writes the entry
back unchanged. Fuse programming holds the image from its start to FUSE_DONE.

The engine enters state 9 (``ONL_STATUS``) in cycle *s* and requests the image
read from cycle *s* + 1 on. The read is granted in the first cycle from then on
in which STATUS.FUSE_BUSY is 0, one cycle later if an IMAGE_LO or IMAGE_HI
read takes the image port in that cycle. Call this cycle *g*. A FUSE_PROG
command reaches the fuse controller in cycle *p*, the cycle before FUSE_BUSY
first reads 1. For an APB write with the TAP idle, *p* is the last wait state
of the transfer, so FUSE_BUSY reads 1 from the cycle in which PREADY is high.

================================ ===============================================
Case                             Outcome
================================ ===============================================
*p* < *g* (programming first)    Programming runs as usual. The read waits
                                 while FUSE_BUSY is 1, the engine stays in
                                 state 9 and requests no way lock meanwhile.
                                 A lock held from the retries is released
                                 with the usual handshake in the cycle after
                                 the engine first sees FUSE_BUSY 1 there, and
                                 step 2 takes it again after the read.
                                 The records hold only the candidates from
                                 before the repair, FUSE_DONE comes before the
                                 repair's log entry, and the repair's
                                 candidates stay in the image for the next
                                 FUSE_PROG.
*p* >= *g*, while the repair     The command is accepted (no CMD_ERR) and
holds the image, *p* = *g*       FUSE_BUSY reads 1 from *p* + 1 as usual.
included                         Programming starts once the repair has
                                 released the image, so its log entry and
                                 interrupt come first and FUSE_DONE later.
                                 The records appended hold the repair's
                                 candidates (the row map of the new spare and
                                 a retire record for each retired spare) in
                                 the usual order, and the image then marks
                                 them fused and no longer candidates.
FUSE_PROG while FUSE_BUSY is 1   Refused with CMD_ERR as always, also while an
                                 accepted command waits for a soft repair
RUN or RELOAD while FUSE_BUSY    Refused with CMD_ERR, so an offline operation
is 1                             never starts between an accepted FUSE_PROG
                                 and its programming
Lock timeout while the repair    ``LOCK_TIMEOUT`` is logged, the entry is
holds the image                  written back as it was read, and a waiting
                                 programming then starts
RUN or RELOAD accepted while the The repair runs to its end, writes its
repair holds the image           image entry and logs as usual, and the slice
                                 then ends (see `Offline commands during a
                                 slice`_). The command runs after that.
``i_rst_n`` during either        Everything restarts with the power-on flow. A
                                 command waiting for the repair has blown no
                                 fuse, and running programming leaves at most
                                 one unsealed record. The image is rebuilt
                                 from the fuses, so a soft repair that was not
                                 programmed is lost and will be found again.
================================ ===============================================

Neither side can wait for the other for long. A soft repair ends within its
lock timeout plus the tests of four spares, and programming ends after at
most 128 records. The engine never holds the way lock while it waits for
programming, because the eFuse's ``busy`` has no bound, so the lock stays
as short as its retry bound says.

Aborts, restore and the way lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A functional write to the way under test during a prediction or test pass is
a write hit. It aborts the run. After a test pass the restore walks the way
(see `Rules at the data port`_), and the run starts again from its prediction
pass. The aborts of all runs of a slice are counted together. When
``ONL_RETRY`` aborts have been counted (at once when ``ONL_RETRY`` is 0), the
next attempt waits for the way lock, and the lock is then kept to the end of
the slice. The handshake and the timeout are in `Way lock`_. A lock timeout
logs ``LOCK_TIMEOUT`` and ends the slice.

A pinned word is written back in true polarity at the end of every slice that
did not repair it. Clearing ``ONL_CTRL.EN`` lets the running slice finish.
A reset ends a slice at once: the engine drops its operation and the lock
request, the ports forget the slice and nothing is restored, so the words of
the way under test are undefined after it.

Offline commands during a slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A RUN or RELOAD is accepted or refused by the same rules whether a slice runs
or not, and BUSY rises in the cycle after the command is accepted. When the
engine is in a slice (``ONL_STATUS`` bit 11), the scheduler holds the command
back and asks the engine to end the slice. The ports stay functional in the
meantime: FUNC_READY stays high, the bank under test keeps the rules of
`Rules at the data port`_, and the engine takes its cycles as in any slice.
FUNC_READY and the ports' ``ready`` fall in the cycle after bit 11 falls, and
the command then runs as specified for it. When no slice runs, the command
starts in the cycle it is accepted, as before. Bit 11 in the cycle in which
the command is accepted alone decides which of the two happens, because from
that cycle on the engine takes or skips no array until the command has ended.
An interval that ends in the acceptance cycle therefore starts no slice and
writes no ``NOT_INIT`` entry.

How the engine ends the slice depends on its state in the cycle in which
BUSY rises:

=============================================== ===============================================
Engine state (``ONL_STATUS`` code)              Steps before the command runs
=============================================== ===============================================
Run start (2), prediction pass (4), signature   The engine drops its operation and goes to the
check (7)                                       slice end (10)
Test pass (5)                                   It stops the pass as on a write hit, restores
                                                every inverted word (6), then goes to the slice
                                                end
Restore (6)                                     It finishes the restore, then goes to the slice
                                                end
Pinned word write-back (8), slice end (10),     It finishes the step and goes on to the slice
lock release (11)                               end
Waiting for the lock before an attempt (3)      It withdraws the request at once, without
                                                waiting for the timeout, and goes to the slice
                                                end. Nothing is inverted in this state.
Soft repair (9), or waiting for the lock for a  The repair runs to its end and logs
repair (3)                                      ``REPAIRED``, ``UNREPAIRABLE`` or
                                                ``LOCK_TIMEOUT`` as usual, then the slice ends.
                                                A repair that gives up does not migrate.
Migration step 0 (15), spare test (12), waiting The migration stops with ``MIGRATE_STOPPED``
for the lock for the copy (3), copy (13)        (see `Migration (field build)`_), then the
                                                slice end
Migration switch (14)                           The switch completes and logs ``MIGRATED``,
                                                then the slice end
=============================================== ===============================================

The slice end writes back a pinned word and releases the lock with the usual
handshake, so ``gnt`` is low by the cycle in which bit 11 falls. Every
word of the way under test then holds its last functional write in true
polarity, so a RELOAD that loads the same repair as the collars hold leaves
every word of every array as it was. The one exception is a pinned word,
whose cells failed. It goes back to its own row, as at the end of a slice that
logs ``TRANSIENT``. A slice that logs ``UNREPAIRABLE`` has already put the
collar back to match the image (see `Soft repair`_), so the reload moves no
row of that array.

A slice ended this way writes no log entry of its own, and a located address
whose retests have not finished is dropped without an entry. The slice counts
in ``ONL_SLICES`` as an ended slice. A write hit while the slice is being
ended counts as an abort as in any slice: in a test pass it stops the pass,
and the restore that follows also serves the command. The log, its counters
and ``ONL_SLICES`` are kept through RUN and RELOAD, and only a reset clears
them.

From acceptance to bit 11 falling the engine needs at most one restore walk
(three engine operations per word), two writes of a pinned word and the lock
release. A soft repair in progress adds its own time, which includes up to
``ONL_TIMEOUT`` cycles of waiting for the lock. A migration in steps 0 to 2
adds the write of its map word, and one in its switch adds the rest of the
switch, a few cycles and the image grants.

Log and interrupts
~~~~~~~~~~~~~~~~~~

Each slice writes at most one log entry, except skipped arrays, which write
one each. The log is an 8-entry FIFO, read through ``ONL_LOG``. An entry that
finds it full is counted in ``ONL_LOG_STATUS`` and dropped.

=============== ==== ===================================== =====================
Kind            Code Written when                          Address
=============== ==== ===================================== =====================
NOT_INIT        1    an enabled array is not initialized   0
TRANSIENT       2    the retests differ                    located address
UNLOCATED       3    the locating rerun located nothing    0
LOCK_TIMEOUT    4    the way lock was not granted in time  0, or the address
                                                           under repair
UNREPAIRABLE    5    no usable spare was left              located address
REPAIRED        6    a soft repair was loaded              located address
MIGRATED        7    a migration switched the map          0
SPARE_BAD       8    the spare failed a migration          1 spare test, 2 copy
MIGRATE_REFUSED 9    step 0 refused the migration          1 map valid, 2 spare
                                                           bad, 3 spare not free
MIGRATE_STOPPED 10   an offline command stopped it         the step, 0 to 2
=============== ==== ===================================== =====================

The array of a migration's entries is the replaced way (``bank*16 + way``),
and so is the array of a slice of a replaced way, whose cells are the spare's.
A migration that follows a slice's soft repair writes its entry in place of
the slice's, so the slice still has one.

Every entry other than ``REPAIRED`` and ``MIGRATED`` pulses the error event
(IRQ_STATUS bit 9, ONL_ERROR) in the cycle it is written, so the bit is set in the next cycle. A
repair pulses the repair event (bit 8, ONL_REPAIR) one cycle earlier than its
entry. If its image write is granted in cycle *w*, the event pulses in *w* + 1,
and both the ``REPAIRED`` entry and bit 8 appear in *w* + 2. A repair that
gives up after its last image write in *w* writes ``UNREPAIRABLE`` in *w* + 2,
which sets bit 9 in *w* + 3.

Registers
~~~~~~~~~

The engine's registers sit at word addresses 0x040 to 0x05F. An offset that
is not listed answers with ``err``. Writes to read-only registers are ignored.

======= =============== ========== ================================================
Address Name            Reset      Fields
======= =============== ========== ================================================
0x040   ONL_CTRL        0x4        [0] EN, [2:1] ALG
0x041+i ONL_MASKi       0xFFFFFFFF bit *j* enables array 32\ *i* + *j*, *i* = 0 to 3
0x045   ONL_INTERVAL    4096       [23:0] cycles from a slice end to the next start
0x046   ONL_STARVE      4          [7:0] starvation interval, 0 stores 1
0x047   ONL_RETRY       3          [3:0] aborts before the way lock
0x048   ONL_TIMEOUT     0x100000   [23:0] lock timeout in cycles, 0 stores 1
0x049   ONL_STATUS      0          read-only: [3:0] state, [10:4] array of the
                                   slice, [11] in a slice, [12] way locked,
                                   [13] a word is pinned
0x04A   ONL_SLICES      0          [15:0] slices ended, [31:16] aborts. Both
                                   saturate, a write clears both. A migration
                                   by command counts as a slice.
0x04B   ONL_COUNTS      0          every entry the engine writes, lost ones
                                   included, by kind, saturating at 255:
                                   [7:0] REPAIRED and MIGRATED, [15:8]
                                   TRANSIENT, [23:16] UNLOCATED, LOCK_TIMEOUT,
                                   UNREPAIRABLE, SPARE_BAD, MIGRATE_REFUSED and
                                   MIGRATE_STOPPED, [31:24] NOT_INIT. A write
                                   clears all four.
0x04C   ONL_LOG_STATUS  0          [3:0] entries held, [15:8] entries lost
                                   (saturating). A write clears the lost count.
0x04D   ONL_LOG         0          read pops the oldest entry: [31] valid,
                                   [27:24] kind, [22:16] array, [8:0] address.
                                   Reads 0 when empty.
0x04E   ONL_MIGRATE     0          write: [3:0] way, [6:4] bank starts a
                                   migration (see `Migration (field build)`_),
                                   refused with ``err`` while [0] reads 1.
                                   Read: [0] a command is pending or a
                                   migration runs, [2:1] its step (0 while
                                   pending, the last step reached once it has
                                   ended), [7:4] way and [10:8] bank of the
                                   last command
0x050+i ONL_INITi       0          initialized bit of array 32\ *i* + *j*, *i* = 0
                                   to 3 (see `Slice selection`_)
======= =============== ========== ================================================

ALG is taken when a slice starts, and every other setting acts at once. The
STATUS state codes are 0 idle, 1 waiting for the
interval, 2 run start, 3 waiting for the lock, 4 prediction pass, 5 test pass,
6 restore, 7 signature check, 8 pinned word write-back, 9 soft repair, 10 slice
end and 11 lock release. A migration shows 15 in step 0 (the map word), 12 in
the spare test, 3 while it waits for the lock, 13 in the copy and 14 in the
switch, and then 10, 8 and 11 as a slice does.

The three limits are not sampled at the start of a slice. A new value is in
force from the cycle in which its write is acknowledged, also in the middle
of a slice, and a limit lowered below what has already been counted does not
undo anything:

=============== ===============================================================
Register        Write during a slice
=============== ===============================================================
``ONL_RETRY``   The running attempt goes on. The value is compared with the
                aborts counted when the engine decides how the next attempt
                starts, which is at a write hit in a prediction pass and at the
                end of the restore after a write hit in a test pass. If the
                count has reached the value, that attempt waits for the lock.
                A raised value lets further attempts run without the lock.
``ONL_TIMEOUT`` A request that has already waited the new value drops ``req``
                in the cycle after the acknowledgement and logs
                ``LOCK_TIMEOUT``. Otherwise ``req`` drops in cycle *r* + the
                new value, as in `Way lock`_. A granted slice is not affected.
``ONL_STARVE``  An operation that has already waited the new interval takes
                the cycle after the acknowledgement. Otherwise it waits the
                new interval from its first wanted cycle.
=============== ===============================================================

For example, with ``ONL_RETRY`` at 4 and two aborts counted, a write of 1
lets the running attempt finish. If a third write hit aborts it, the next
attempt waits for the lock. A slice therefore never sees more aborts without
the lock than the largest ``ONL_RETRY`` written during it.

Rules at the data port
~~~~~~~~~~~~~~~~~~~~~~

These rules were settled with the protocol models (see `Way lock`_), and they
say what the controller sees on the data port of the bank under test.

* Every write of the online engine is read back while the engine still holds
  the true word, and functional reads of that address are served from the
  held word until the read-back has been compared (see `Held word`_). On a
  mismatch the engine keeps the true word, serves functional reads of that
  address from it until the repair is in place, and copies it, not the damaged
  word, into the spare row. A functional read never returns a value other than
  the last functional write.
* Every output bit of a fold into the per-word hash or into the 32-bit MISR is
  the XOR of an odd number of data bits, so a fully inverted word always
  changes the fold. A signature mismatch without a located address starts one
  locating rerun. If that rerun does not locate the address either, the slice
  logs an error and the array is reported for an offline test.
* During a restore, a functional write to the word the engine is restoring is
  stored in true polarity, cancels the engine's pending write to that word and
  counts the word as restored, so a restore ends within a bounded number of
  engine cycles whatever the write traffic.
* The bank port under test keeps, for the target way, the element's pointer
  and direction, the polarity of words the element has not reached yet, the
  polarity of words it has passed, and a current-word register (address and
  polarity). A functional read or write of the target way is corrected by the
  current-word polarity when it addresses that word, and otherwise by the side
  of the pointer it falls on. Every engine write to the current word flips its
  polarity, and when the pointer moves on, the word it leaves must hold the
  passed polarity.
* The engine takes the data port only in a cycle without a functional
  request. After ``ONL_STARVE`` cycles in a row in which it wanted the port and
  did not get it, it takes the next one, and the functional request of that
  cycle sees ``ready`` low. Cycles in which the bank port is not ready are not
  counted, and a stolen cycle that meets one is taken in the next ready cycle. That request must stay presented unchanged and is
  taken in the following cycle, because the engine never takes two cycles in a
  row this way.
* The engine's first read of a word in an element gives the held true word
  (read data corrected by the word's polarity). The engine writes from it no
  earlier than the cycle after the read data returns. There is no bypass from
  read data to write data.
* A write hit is stored with the polarity the tables give that word in the
  write's cycle. In the same cycle the engine drops its held word, any engine
  read returning in that cycle and its next write. The restore then walks the
  way from word 0 upwards. Words below the restore pointer are in true
  polarity, and the others keep the polarity the slice tables give them.

Held word
~~~~~~~~~

An engine write can land on a cell that cannot take the value, and only the
read-back a few cycles later shows it. In between, the array holds the wrong
value while the port already counts the word in its new polarity. To keep
functional reads right in that time, the engine holds the true word of each
write it makes to the way under test in a test pass or a restore. The window
opens in the cycle after the port takes the write and closes in the cycle
after the write's read-back has been compared. Inside it, functional reads of
that address are served from the held word, as reads of a pinned word are,
and functional writes of it update the held word. A read-back that matches
closes the window, and reads go to the array again. One that differs makes
the held word the pinned word, with the value it holds at that time.

For example, March C- writes ~x over word 7 of way 5 in the test pass, and
bit 17 of that word is stuck at the value of x. A snoop of word 7 in the next
cycle would get x with bit 17 inverted from the array. It gets x from the
held word instead, and so does every read up to the pin, which follows the
read-back's compare without a gap.

One word is held at a time, and only while no word is pinned. A pinned word
covers its own address, so the retest of a pinned word needs no window. A
write to another word while one is pinned opens none, which means that a
second failing word in one slice is not covered.

============================================= ===============================================
Meets the window                              Outcome
============================================= ===============================================
Functional read or snoop of the held word     Returns the held word
Functional write of the held word in a test   Stored in the array as any write, and the held
pass                                          word takes its value. It is a write hit, so the
                                              run aborts and the window stays open into the
                                              restore.
Functional write of the held word in a        Stored with the polarity of the tables, and the
restore before the restore reaches it         held word takes its value
Write hit to another word, or a stop for an   The run aborts or stops and the read-back is
offline command, before the read-back         dropped. The window stays open into the restore.
Restore reaching the held word                The restore writes the held word in true
                                              polarity, whatever polarity the tables give the
                                              word, and reads it back. A match closes the
                                              window and a mismatch pins the word.
Functional write of the held word in its      Stored in true polarity, the engine's write is
restore step                                  cancelled, and the window closes
Read-back of another word fails in the        That word is pinned and the held word is let go
restore while one is held                     without a read-back
Reset                                         The window closes with the slice, and the way
                                              under test is undefined as after any reset in a
                                              slice
Migration                                     Its passes write only the spare array, so they
                                              open no window. A pinned word that it carries is
                                              served from the pin.
============================================= ===============================================

``ONL_STATUS`` bit 13 shows only pinned words, never a held word.

Where the engine and other requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of the way lock are in its own table below. These are the others.

=============================================== ===============================================
Case                                            Outcome
=============================================== ===============================================
Read of a pinned word                           Returns the pinned true word, also while its
                                                row moves to a spare
Read of a word between an engine write of it    Returns the held true word (see `Held word`_)
and that write's read-back
Write of a pinned word                          Stored in the array as any write, and the pinned
                                                word takes the new value
Write hit during a prediction pass              The run aborts and restarts, nothing to restore
Write to the way under test between runs, or    No abort. It is stored with the polarity of the
while the engine waits for the lock             tables, which is true in those phases.
Write of the word during its pinned write-back  The device write wins and the engine's write is
                                                dropped
Engine operation in a stolen cycle              ``ready`` is low for that one cycle on the bank,
                                                whichever way the request was for
RUN or RELOAD accepted during a slice           The slice is ended as in `Offline commands
                                                during a slice`_ while the ports stay up, then
                                                the command runs. A RUN clears every bit of
                                                ``ONL_INIT``, a RELOAD keeps them.
Second RUN, RELOAD or FUSE_PROG while a slice   Refused with CMD_ERR, because BUSY is set
is being ended
``ONL_CTRL`` write while a slice is being ended Stored and used as during any slice. The slice
                                                is ended all the same.
``i_rst_n`` during a slice, also while it is    The slice ends at once without a log entry or
being ended                                     restore, the lock request drops, the way under
                                                test is undefined and the registers are reset
Fuse programming and a soft repair              One holds the image at a time, the earlier one
                                                first (see `Soft repair and fuse programming`_)
Write of ``ONL_CTRL``, mask or interval during  Used from the next slice on. Clearing EN lets the
a slice                                         running slice finish.
Read of ``ONL_LOG`` when it is empty            Returns 0 and pops nothing
A log entry while ``ONL_LOG`` is read           The read pops first, so a full log takes the
                                                entry
=============================================== ===============================================

Way lock
--------

A write hit aborts an online slice, so a way that the device writes often
would never finish its test. After ``ONL_RETRY`` aborted attempts of one
slice, the engine asks the cache controller to keep writes and fills off that
way for one slice. Each bank has its own lock port, and the lock covers one
way of that bank.

========================= ====== ==============================================
Port                      Dir    Description
========================= ====== ==============================================
``o_lock_req[b]``         out    Lock request of bank *b* (``lock_req_t``):
                                 ``req`` and ``way``. ``way`` is stable while
                                 ``req`` is high.
``i_lock_gnt[b]``         in     Grant of bank *b*, one bit
========================= ====== ==============================================

Handshake
~~~~~~~~~

The restore of the last aborted attempt has finished before ``req`` rises, so
every word of the way is in true polarity while the engine waits. Take cycle
*r* as the cycle in which ``req`` rises for way 7 of bank 2:

=================== ===== ===== ==============================================
Cycle               req   gnt   What happens
=================== ===== ===== ==============================================
*r*                 1     0     The controller sees the request and from now on
                                issues no new write or fill to way 7.
*r* + 1 to *g* - 1  1     0     Writes and fills to way 7 already in flight are
                                taken by the data port. Reads, snoops and
                                accesses to other ways go on.
*g*                 1     1     The controller grants, no earlier than the
                                cycle after its last write to way 7 was taken.
*g* + 1 to *e* - 1  1     1     The engine runs the slice. No functional write
                                or fill reaches way 7.
*e*                 0     1     The engine releases at the end of the slice.
*e* + 1             0     0     The controller drops ``gnt`` and may write way
                                7 again.
*e* + 2             0/1   0     Earliest cycle for a new request.
=================== ===== ===== ==============================================

A write or fill counts as in flight when the controller committed it before
it saw ``req``. A request that the data port held off with ``ready`` low is in
flight too. It must stay presented and be taken before the grant, because the
controller can neither withdraw it nor let it through under the lock.

The lock timeout (``ONL_TIMEOUT``) counts from cycle *r* and stops when the
engine sees ``gnt`` high. If ``gnt`` is still low in cycle *r* +
``ONL_TIMEOUT`` - 1, the engine drops ``req`` in cycle *r* + ``ONL_TIMEOUT``,
logs ``LOG_LOCK_TIMEOUT`` and skips the slice. There is nothing to restore
then, because nothing was inverted under the request. Once granted, the slice
runs to its end without a time limit.

Three rules keep a request and a grant from crossing:

* The controller raises ``gnt`` only when ``req`` is high in that cycle or
  was high in the cycle before, and drops it in the cycle after it sees
  ``req`` low. This holds also when ``req`` falls before any grant (a
  timeout), so a grant raised in the cycle of the release is high for
  exactly one cycle.
* The engine ignores ``gnt`` while its own ``req`` is low.
* After dropping ``req``, the engine keeps it low until it has seen ``gnt``
  low in a cycle after the drop, and for at least two cycles.

Where requests meet on the way under test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================================== ===============================================
Case                                            Outcome
=============================================== ===============================================
Write or fill while the slice runs unlocked     Stored polarity-corrected, so later reads see
                                                it. The slice aborts and is restored, then
                                                retried or locked.
Write during the restore to the word the engine Stored in true polarity. The engine's write to
has read and not yet written back               that word is cancelled and the word counts as
                                                restored.
Write during the restore to any other word      Stored polarity-corrected. The restore reaches
                                                it later and leaves it true.
Write or fill in flight when ``req`` rises      Taken normally and stored true, with no abort.
                                                The grant waits for it.
Write held by ``ready`` low when ``req`` rises  In flight. Taken in the next cycle, before the
                                                grant.
New write or fill after the controller sees     Held by the controller until the cycle after
``req``                                         ``gnt`` drops.
Read or snoop, with or without the lock         Served and returns the last functional write,
                                                also for a word in mid read-invert-write. It
                                                waits at most one cycle for the engine.
Access to another way of the bank               Not affected by the lock. It can wait one cycle
                                                for the engine like any other request.
``gnt`` rises in the cycle ``req`` falls on     The engine ignores the grant, the slice is
a timeout                                       skipped and logged, and ``gnt`` is low one cycle
                                                later.
Functional write to the way while ``gnt`` is    A controller error. The port still stores it
high                                            polarity-corrected, and the slice aborts and
                                                restores as on a write hit.
=============================================== ===============================================

Protocol models
~~~~~~~~~~~~~~~

Two Murphi models in ``dv/model`` check these rules. ``make model`` builds
and runs both with rumur and the C compiler, outside CI, and fails when
either tool is missing or a model runs past five minutes. The first model has the engine, the bank port
and the controller exchange the edges of ``req`` and ``gnt`` as messages, with
writes to the way arriving without bound. A message that a state does not
expect is an error. The second model steps the bank port's online state one
clock at a time against every functional request sequence, with a March B
slice, a write hit at any point and the restore.

=================== =============================== ========= ======== =====
Model               Size                            States    Rules    Time
=================== =============================== ========= ======== =====
``cnm_waylock``     2 words, 1-bit data, 2 retries, 47,048    123,628  < 1 s
                    2 writes in flight, timeout 2,
                    starvation 2, migration copy
                    and switch
``cnm_online_port`` 3 words, 1-bit data, March B,   33,344    190,382  2 s
                    starvation 2
=================== =============================== ========= ======== =====

Both check that a functional read always sees the last functional write and
that the stored polarity of every word matches the port's tables. The first
also checks that no engine operation runs under the lock unless the
controller has granted and has no write in flight, that every word is true
between slices, and that a slice ends within its retry bound (``ONL_RETRY``
attempts and their restores, the timeout and one locked slice). The first
model also runs a migration from the copy's lock request on: after the
grant the engine copies every word to the spare, switches the way to it
and releases the lock, and at the switch the spare must hold the last
write of every word. The spare test needs no lock and leaves the way alone,
so the model leaves it out, and it has no pinned word. The second
also checks that every engine read matches the held true word, that no
functional request waits two cycles in a row, and that the pointer leaves
every word in the passed polarity. In both, a slice end must stay reachable
from every state, and a state with no way forward is an error.

While the models were written, these cases failed and settled the rules
above:

* Grant crossing a timeout. The engine timed out and dropped ``req`` in the
  cycle the controller granted, then started the next attempt and took the
  old grant as its own while the controller was writing the way again. This
  gave the three crossing rules.
* Release before grant. The baseline protocol did not say what the
  controller does when ``req`` falls before ``gnt`` rises. It now drops any
  grant and returns to normal writes.
* Restore re-reads. When a write to the word under restore made the engine
  read that word again, a write every starvation interval kept the restore
  going past the retry bound. This confirms the restore rule of the online
  test rules.
* Stalled write at the end of a restore. When the lock took effect in the
  cycle of the last restore write, a write held by ``ready`` low could neither be
  taken nor withdrawn and the port stopped. A held request therefore counts
  as in flight.
* Without the current-word register, the second write of a March B element
  to one word left the tables wrong within a few cycles.

The models leave out the prediction pass, the MISR, the hash, retests, soft
repair, faults, resets and more than one bank or way. Fills are modelled as
writes, and reads in the first model are checked on every state instead of
being sent as messages. The first model runs two read-invert passes per
attempt instead of a March element. The second model takes the grant as one
step once no write is held, and leaves the handshake to the first model. Its
progress check is reachability, so the bound on a slice comes from the first
model only, counted in engine operations rather than cycles.
