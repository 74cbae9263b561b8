Cornettin-MBIST interface specification
=======================================

Cornettin-MBIST owns the 176 SRAM arrays of a 1 MiB, 16-way, 8-bank device
cache. It presents them to the cache controller as eight bank ports, and it
tests and repairs them. At power-on it loads the repair held in eFuses, runs
March C- over every array when the ``bist_on_reset`` strap is set, analyses the
fails against four spare rows and one spare I/O per array, loads the repair
into the arrays' collars through a serial chain and then raises ``func_ready``.
Later tests, fuse programming and all status reads go through the IEEE 1149.1
TAP.

This document covers the factory build, top module ``cnm_mbist_factory``. The
field build (``cnm_mbist_field``) adds an APB4 slave, an interrupt, the online
test engine, a way-lock port and the coherence-event recorder. Those units and
their ports are not built yet, so they are not specified here.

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
``i_bist_on_reset``     in     Strap, sampled in the first cycle after ``i_rst_n``
                               rises. 1 runs March C- at power-on.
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

Arrays
------

================ ===== ================= ================== ========================
Type             Count Logical           Physical           Array id
================ ===== ================= ================== ========================
data             128   512 x 128         516 x 129          ``bank*16 + way``
tag              32    128 x 104         132 x 105          ``128 + bank*4 + t``
snoop filter     16    128 x 60          132 x 61           ``160 + bank*2 + s``
================ ===== ================= ================== ========================

A tag array holds four ways of 26 bits. Physical rows at and above the logical
depth are the spare rows, so spare row *i* of a data array is physical row
512 + *i*, and of a tag or snoop-filter array physical row 128 + *i*. The top
physical bit (128, 104 or 60) is the spare I/O. Each array has a fail lane,
lane = id mod 32.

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
offline operation started from the registers (a March run or a repair reload).
In the factory build nothing else lowers it, so a port is either ready every
cycle or not at all.

Through its port, an array behaves as a plain RAM of its logical size: a read
returns the last value written to that word. The repair is invisible. Words
never written since the last power-on flow or offline run read as 0 after a
power-on flow (March C- and the initialization sweep both leave every word 0),
and are undefined after an on-demand run or a reload.

Logical to physical mapping, for a repaired array:

* Row remap. If a valid, not retired spare entry *i* holds the logical row, the
  access goes to spare row *i*. Otherwise it goes to the physical row of the
  same number.
* I/O shift. With a column entry for failing I/O *k*, logical bit *j* is
  stored in physical bit *j* for *j* < *k* and in *j* + 1 for *j* >= *k*. Without
  one, logical bit *j* is physical bit *j*, and the spare I/O is written 0.

Offline test
------------

Offline tests run in the physical domain. The remap and the shift are bypassed,
so the spare rows and the spare I/O are tested as ordinary cells. A run tests a
set of arrays of one type in sessions. All arrays of a session execute the same
operation in the same cycle, at most ``BUDGET`` arrays at once (1 to 32,
default 16).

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
4 init      ⇕(w0)                                                     1n
7 table     elements ELEM0 to ELEM(n-1) of the registers
=========== ======================================================== ========

Either-direction elements run ascending. A descending element visits the
addresses in the exact reverse of the ascending order. A pause element issues
no operation for its programmed number of cycles. Each non-pause element
performs, at each address in turn, its operations in order, one per cycle.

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
run is kept. A cell that fails in both runs is hard. Every allocation of the
kept result that covers at least one hard cell and is not already fused becomes
a fuse candidate. An allocation that covers no hard cell is transient. It stays
in the repair, so that the cache never uses a failing cell, but it is never a
fuse candidate, and the array is flagged transient. Arrays of a retest or rerun
session always have distinct lanes, so no two arrays of a session share analysis
state.

If a fused spare row is found to fail in an included column, it is retired: the
image marks it retired and a fuse candidate for a retire record, and its row is
given another spare.

Fail lanes keep the analysis to one event per cycle. A lane drops the
reports that cannot change its array's repair: every report once the array
is unrepairable, single-cell reports in the excluded column, and an exact
repeat of the report it queued last. When both entries of its queue are
full, the March engine is held. A single-cell report that still finds no
room is forgiven if its column proves to be a must-repair column before the
run ends, because that column's exclusion covers it. Any other report that
finds no room overflows the lane.

If the first run of an array is unrepairable, the array is retested too, and
then every allocation of the kept result that is not fused counts as hard.
A hard defect left out of the fuses costs more than a spare fused for a
transient. For a row that needed a spare at once (a multi-bit fail, or fails
in two columns) the comparison between runs is made per row. Among valid
repairs with the fewest spares, the analysis prefers no column repair, then
the lowest column.

A lane that cannot keep up with its fails overflows. The array's result for
that run is discarded, and the array is run again after the pass in a session of
at most two arrays. An array that overflows when run alone is reported with
``overflow`` and ``unrepairable`` set.

Power-on flow
-------------

After ``i_rst_n`` rises the subsystem, with every port not ready:

1. clears the result file and the repair image,
2. loads the fuse records into the image,
3. if ``i_bist_on_reset`` is 1, runs March C- with the solid background over all
   176 arrays in sessions of at most BUDGET arrays of one type in id order, with
   the analysis, the retest sessions and the overflow reruns; if it is 0, writes
   0 to every word of every array in sessions at the budget, without analysis,
4. loads the repair image into the collars through the serial chain and reads it
   back to check it,
5. raises ``o_func_ready`` and every port's ``ready``.

If the chain check fails, ``func_ready`` stays low and STATUS.CHAIN_ERR is set.
CTRL.RELOAD retries the load. The POWERON register holds the number of cycles
from the first cycle after ``i_rst_n`` rises until the flow ends, which is
one cycle before ``o_func_ready`` rises. ``o_func_ready`` and the ports'
``ready`` rise in the same cycle and fall in the same cycle. With a budget of 16 this is at most 150,000 cycles for
the fault populations of the power-on test.

Result file
-----------

One 32-bit entry per array, read through SEL and RESULT. Entries are cleared at
power-on and written when an array's test ends.

========= ================ ======================================================
Bits      Field            Meaning
========= ================ ======================================================
0         tested           the array was tested since power-on
1         failed           the kept run saw at least one failing read
2         unrepairable     no valid repair was found
3         transient        the kept repair holds an allocation that covers no hard cell
4         overflow         the array's lane overflowed in its last run
5         repaired         at least one spare row or the spare I/O is in use
8:6       rows_used        spare rows in use, fused ones included
9         spio_used        the spare I/O is in use
13:10     spare_bad        spare row *i* failed in an included column
14        spio_bad         a cell of the spare I/O failed
15        hard             the run added at least one fuse candidate
23:16     fail_count       failing reads of the kept run, saturating at 255
31:24     reserved         0
========= ================ ======================================================

Repair image
------------

One 64-bit entry per array (``img_entry_t``), the master copy of the repair.
It is read through SEL, IMAGE_LO and IMAGE_HI.

========= ================ ======================================================
Bits      Field            Meaning
========= ================ ======================================================
12i+0     spare[i].valid   spare row *i* replaces ``row``
12i+9:1   spare[i].row     logical row (7 bits used for tag and snoop filter)
12i+10    spare[i].fused   the entry comes from a fuse record
12i+11    spare[i].cand    fuse candidate (row map, or retire when ``retired``)
48        col.valid        the spare I/O replaces ``idx``
55:49     col.idx          failing main I/O
56        col.fused        the entry comes from a fuse record
57        col.cand         fuse candidate
61:58     retired[i]       spare row *i* is retired and never used
62        spio_retired     the spare I/O is retired
63        reserved         0
========= ================ ======================================================

The chain loads each collar with ``valid & ~retired`` for every spare entry
and ``col.valid & ~spio_retired`` for the column.

Fuses
-----

The eFuse holds 128 records of 32 bits. A blown bit reads 1 and cannot be
cleared.

========= ========= =============================================================
Bits      Field     Meaning
========= ========= =============================================================
31        seal      programmed last, 1 marks a complete record
30:29     kind      1 row map, 2 column map, 3 retire, 0 not used
28:21     id        array id
20:19     spare     spare row index
18:10     addr      logical row (row map), failing I/O (column map). For a
                    retire record, addr[8] = 1 retires the spare I/O and 0 the
                    spare row ``spare``.
9:8       reserved  0
7:0       crc       check over bits 30 down to 8
========= ========= =============================================================

The check is computed by an 8-bit MISR of the signature unit (see
`Signature unit`_) with polynomial x^8 + x^2 + x + 1, starting from 0xFF, fed
bits 30 down to 8 one per clock on input y0 with the other inputs 0. The
nonzero start value stops a record whose programming was cut short from
checking good by chance, and the seal bit, programmed last, marks the record
complete.

Power-on load. Every slot is read in order. An all-zero slot is blank. A slot
that is sealed, has a good check and a known kind is applied to the image:

* row map: spare ``spare`` of array ``id`` becomes valid for ``addr`` and fused,
  and any other valid spare entry of the array for the same row is cleared;
* column map: the column entry becomes valid for ``addr`` and fused;
* retire: the spare row (or the spare I/O) is marked retired and its entry is
  cleared.

A later record for the same spare wins. A row map of a tag or snoop-filter
array uses the low 7 bits of ``addr``. Any other non-blank slot is bad,
including one whose ``id`` is 176 or above. Bad
slots are counted (FUSE register), skipped and never reused. New records are
appended after the last non-blank slot.

Programming (CTRL.FUSE_PROG) appends one record for each fuse candidate, in
array id order and, within an array, spare rows 0 to 3 and then the column.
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
blow bit ``bit_sel`` of it. ``busy`` is high from the next cycle until the
operation ends, for at least one cycle. After a read, ``rdata`` holds the word
from the first cycle in which ``busy`` is low again until the next request.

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
the access twice. Capture-DR loads the status and, for a completed read, its
data. After ``trst_n`` and before the first access the status is 000. A TAP test
therefore shifts the request in, goes through Run-Test/Idle for at least 16
TCK cycles, and shifts again to collect the result. An access is refused with
``err`` when the ``clk`` domain is in reset, or when the register address is
unknown. Writes to read-only registers are ignored and are not errors.

Registers
---------

32-bit registers at word addresses. Writes to read-only fields are ignored.

======= =========== ===== ====================================================
Address Name        Reset Fields
======= =========== ===== ====================================================
0x000   ID          fixed 0xC0A70100
0x001   CTRL        0     [0] RUN, [1] FUSE_PROG, [2] RELOAD. Writing 1 starts
                          the command. Reads 0.
0x002   STATUS      0     see below
0x003   BUDGET      16    [5:0] arrays per session. A field value of 0 reads
                          back 1, above 32 reads back 32.
0x004   ALGO        2     [2:0] algorithm code, [3] row-fast, [8:4] table
                          elements (1 to 16)
0x005   BGSEL       1     [12:0] backgrounds, bit = code
0x006   RANGE       0xAF00 [7:0] first array id, [15:8] last array id
0x007   POWERON     0     cycles of the last power-on flow (read-only)
0x008   FUSE        0     [7:0] slots used, [15:8] bad records (read-only)
0x009   SEL         0     [7:0] array id for RESULT and IMAGE (above 175
                          they read undefined values)
0x00A   RESULT      -     result entry of SEL (read-only)
0x00B   IMAGE_LO    -     image entry of SEL, bits 31:0 (read-only)
0x00C   IMAGE_HI    -     image entry of SEL, bits 63:32 (read-only)
0x010+e ELEMe       0     table element *e* = 0 to 15, layout below
======= =========== ===== ====================================================

STATUS bits. BUSY, FUNC_READY, POWERON_DONE and FUSE_BUSY show the present
state. The others are sticky and are cleared by writing 1.

==== ================ =========================================================
Bit  Name             Set when
==== ================ =========================================================
0    BUSY             a power-on flow, run or reload is in progress
1    FUNC_READY       ``o_func_ready`` is high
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
==== ================ =========================================================

Element layout (``march_elem_t``): [2:0] number of operations (1 to 6), [4:3]
direction (0 up, 1 down, 2 either), [5] pause, [17:6] operations, two bits
each with operation *i* at [7+2i:6+2i] (0 r0, 1 r1, 2 w0, 3 w1), [31:18] pause
length in cycles.

CTRL.RUN runs the algorithm of ALGO with the backgrounds of BGSEL over the
arrays RANGE first to last, in sessions at BUDGET, with the analysis and the
repeat-run rule. The ports are not ready from the command until the repair has
been reloaded and checked at its end. RUN_DONE is set at the end. The command
is refused with CMD_ERR while BUSY or FUSE_BUSY is set, or when first > last or
last > 175. CTRL.RELOAD loads and checks the chain only. CTRL.FUSE_PROG is
refused while BUSY or FUSE_BUSY is set.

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
Register write to STATUS sticky bit while it is set   the write of 1 clears it; an event in the
again in the same cycle                               same cycle wins and keeps it set
===================================================== =========================================

Resets of one domain
--------------------

``i_rst_n`` alone. Every ``clk`` state is reset, the ports drop ``ready`` in the
first cycle of reset and the power-on flow starts again when ``i_rst_n``
rises. An eFuse program in flight is abandoned, leaving at most one unsealed
record. The TAP keeps its state. TAP accesses during the reset and until the
``clk`` side has left it are refused with ``err``. The first TAP access whose
Update-DR comes after the reset has ended is carried out.

``i_trst_n`` alone. The TAP controller goes to Test-Logic-Reset with IDCODE
selected, without needing TCK. A register access that has not yet been issued
on ``clk`` is dropped. The ``clk`` domain and the ports are not affected.

Online test rules for the field build
-------------------------------------

The online test engine is not built yet. These rules are settled now because
they change what a user of the field build can observe.

* Every write of the online engine is read back while the engine still holds
  the true word. On a mismatch the engine keeps the true word, serves
  functional reads of that address from it until the repair is in place, and
  copies it, not the damaged word, into the spare row. A functional read never
  returns a value other than the last functional write.
* Every output bit of a fold into the per-word hash or into the 32-bit MISR is
  the XOR of an odd number of data bits, so a fully inverted word always
  changes the fold. A signature mismatch without a located address starts one
  locating rerun. If that rerun does not locate the address either, the slice
  logs an error and the array is reported for an offline test.
* During a restore, a functional write to the word the engine is restoring is
  stored in true polarity, cancels the engine's pending write to that word and
  counts the word as restored, so a restore ends within a bounded number of
  engine cycles whatever the write traffic.
