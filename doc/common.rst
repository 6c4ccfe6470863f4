Common library
==============

The common library in ``rtl/common`` holds the small blocks that every unit
shares: a reset synchronizer, a flop FIFO, a register slice, a one-hot decoder,
two RAM wrappers, GF(2^8) arithmetic and two CRC next-state functions. All of them are
Verilog-2005, one module per file, and ``rtl/common/hfh_common.f`` lists them
for the top file list. Stateful blocks use the active-low asynchronous reset
``rst_n``, and the datapath blocks also take the synchronous ``clear``, which
returns them to their reset state.

Reset synchronizer
------------------

``hfh_rst_sync`` asserts its output as soon as ``rst_n_in`` falls and releases
it on the ``STAGES``-th rising edge of ``clk`` after ``rst_n_in`` rises.
``STAGES`` must be at least 2.

============  =========  ====================================
Port          Direction  Description
============  =========  ====================================
clk           in         clock of the released reset
rst_n_in      in         asynchronous reset, active low
rst_n_out     out        reset with synchronized release
============  =========  ====================================

FIFO
----

``hfh_fifo`` is a first-word-fall-through FIFO in flops, meant for small
depths. ``DEPTH`` must be a power of two of at least 2, and ``ADDR_W``
defaults to its base-2 logarithm. The head word is on ``pop_data`` whenever
``empty`` is low, and a push is visible on the cycle after it. A push and a pop
can be taken in the same cycle. The flags and the count are registered.

=================  =========  ===========================================
Port               Direction  Description
=================  =========  ===========================================
clk, rst_n         in         clock and reset
clear              in         synchronous return to the reset state
push               in         write ``push_data`` (never while ``full``)
push_data[W-1:0]   in         word to write
full               out        no push is taken
pop                in         remove the head word (never while ``empty``)
pop_data[W-1:0]    out        head word, valid while ``empty`` is low
empty              out        no word is stored
count[ADDR_W:0]    out        number of stored words
=================  =========  ===========================================

``full`` is high during reset and clear and in the first cycle after either,
so no port accepts a transfer while the FIFO is in reset. Callers must check
``full`` before every push, including the first one after reset. A push or a
pop in the cycle that ``clear`` is high is dropped. The FIFO ignores a push
while full and a pop while empty, and ``hfh_fifo_chk`` flags both as errors.

One-hot decoder
---------------

``hfh_onehot`` turns an ``INDEX_W``-bit index into a ``WIDTH``-bit one-hot vector, all
zero while ``enable`` is low. An index at or above ``WIDTH`` selects nothing. The
arbiter's epoch write enables and the message unit's per-channel marks use it.

Register slice
--------------

``hfh_skid`` is a two-entry register slice. ``m_valid``, ``m_data`` and
``s_ready`` all come from flops, so it cuts every path of a valid/ready
interface, and it passes one word per cycle when ``m_ready`` stays high.
The input follows AXI4-Stream rules and the output keeps them.

=================  =========  ===========================================
Port               Direction  Description
=================  =========  ===========================================
clk, rst_n         in         clock and reset
clear              in         synchronous return to the reset state
s_valid, s_ready   in, out    input handshake
s_data[W-1:0]      in         input word
m_valid, m_ready   out, in    output handshake
m_data[W-1:0]      out        output word
=================  =========  ===========================================

``s_ready`` is low during reset and clear and rises at the first edge after
them. Words held in the slice when ``clear`` is high are dropped. The latency
from input to output is one cycle when the output is not stalled.

RAM wrappers
------------

Two wrappers hide every RAM in the design. Both read with a latency of one
cycle, as the macros do, and neither has a write mask or a reset.

``hfh_ram_sp`` has one port. A cycle with ``en`` high writes ``wdata`` when
``we`` is high, and otherwise reads, with the word on ``rdata`` after the next
edge. A write cycle returns no read data. ``rdata`` is defined only in the
cycle after a read: the behavioral model holds it until the next read, but the
macros may change it after a write, so callers must capture it.

``hfh_ram_1r1w`` has a write port (``we``, ``waddr``, ``wdata``) and a read
port (``re``, ``raddr``, ``rdata``) that work in the same cycle. The read data
of an address that is written in the same cycle is undefined, because the
regfile macros do not define it. The behavioral model returns the old word,
but callers must forward the written word themselves, and ``hfh_ram_chk``
flags a read and a write of one address in one cycle as an error.

=================  ======  =========  ==================================
Port               RAM     Direction  Description
=================  ======  =========  ==================================
clk                both    in         clock
en                 sp      in         access enable
we                 both    in         write enable
addr[ADDR_W-1:0]   sp      in         address
waddr[ADDR_W-1:0]  1r1w    in         write address
wdata[W-1:0]       both    in         write word
re                 1r1w    in         read enable
raddr[ADDR_W-1:0]  1r1w    in         read address
rdata[W-1:0]       both    out        read word, one cycle after the read
=================  ======  =========  ==================================

Both wrappers take ``WIDTH``, ``DEPTH``, ``ADDR_W`` (the base-2 logarithm of
``DEPTH`` by default) and ``MACRO_KIND``. ``DEPTH`` need not be a power of two,
and an address at or above ``DEPTH`` is an error.

Macro mapping
~~~~~~~~~~~~~

Without the define ``HFH_ASAP7_MACROS`` both wrappers are behavioral arrays.
With it, an array of more than 4,096 bits is tiled onto the ASAP7 platform
macros below. Depth tiles are selected by the upper address bits, width tiles
are placed side by side, and the last column is zero-padded. The row of the
last read is registered, so ``rdata`` is an AND-OR of the row outputs behind
the macros. Callers register ``rdata`` before any other logic, to meet the
rule that every macro output is registered before use.

=====  ==================  =====  =====  ===============  ==========
Kind   Macro               Words  Bits   Area (um^2)      Wrapper
=====  ==================  =====  =====  ===============  ==========
1      fakeram7_256x256    256    256    2,751.9          sp
2      fakeram7_64x256     64     256    1,517.4          sp
3      fakeram_256x128     256    128    1,375.9          sp
4      fakeram_256x64      256    64     688.0            sp
5      fakeram7_2048x39    2048   39     3,353.9          sp
1      fakeregfile_128x64  128    64     275.2            1r1w
2      fakeregfile_64x64   64     64     229.3            1r1w
3      fakeregfile_32x46   32     46     82.4             1r1w
=====  ==================  =====  =====  ===============  ==========

With ``MACRO_KIND`` at 0 the wrapper picks the kind with the smallest tile
count times the macro area plus 100 um^2 per tile for the halo and the output
mux. A non-zero ``MACRO_KIND`` forces a kind. For example, the 8,192 x 256
bit hold store takes 32 ``fakeram7_256x256`` tiles, and a 185 x 1,024 bit
1R1W array takes 32 ``fakeregfile_128x64`` tiles (2 rows of 16). The pin
names come from the platform's LEF files. The regfile write mask
``wmask_in`` is tied high, and we take a high mask bit to mean that the bit is
written, since the platform files do not say.

The platform's own Verilog files for these cells do not match their LEF
(the regfile files have single-port pins, and a write ORs into the word), so
we simulate with our own models in ``dv/common_models``, which are never part
of the shipped file list. A single-port model scrambles ``rd_out`` after a
write and holds it while ``ce_in`` is low. A regfile model scrambles a read of
the word written in the same cycle. The models also count their instances, so
the testbench checks the tile counts.

GF(2^8) arithmetic
------------------

The field is GF(2^8) over x^8+x^4+x^3+x^2+1 (0x11D) with alpha = 0x02. All
four blocks are combinational.

================  ===================  ==========================================
Module            Ports                Function
================  ===================  ==========================================
hfh_gf_mul        a, b, p              p = a * b
hfh_gf_inv        a, inv               inv = a^-1, and 0 for a = 0
hfh_gf_pow        e, p                 p = alpha^e, and 1 for e = 255
hfh_gf_log        a, e                 alpha^e = a, and 0 for a = 0
================  ===================  ==========================================

``hfh_gf_mul`` forms the carry-less product and folds bits 8 to 14 back with
constant reduction terms, which gives seven levels of two-input gates after
synthesis. The inverse, power and logarithm tables are case statements written
by ``scripts/gen_gf_tables.py``. The script must be rerun instead of editing
them, and ``gen_gf_tables.py --check`` fails when a committed table differs
from its output.

CRC
---

``hfh_crc32_64`` computes the CRC-32 of IEEE 802.3 (reflected, polynomial
0xEDB88320) over up to eight bytes per cycle. Byte 0 is ``data[7:0]`` and goes
first on the wire, and ``keep`` must be contiguous from byte 0 (0x00 passes the
state through). ``crc_out`` is the running register, not inverted. A frame
starts from 0xFFFFFFFF, and its CRC is the final register inverted, which
equals ``zlib.crc32`` of the frame. Each byte count has its own XOR tree, built
from masks that a constant function computes at elaboration, and ``keep``
selects one of the nine results through an AND-OR. After synthesis the block
has about 4,200 gates and 13 levels when Yosys maps it onto two-input AND, OR and XOR gates.

``hfh_crc16_ccitt_8`` computes CRC-16/CCITT-FALSE (polynomial 0x1021, not
reflected) over one byte, most significant bit first. Starting from 0xFFFF
with no final inversion, the register equals ``binascii.crc_hqx(data,
0xFFFF)``.

============  =========  =====================================
Port          Direction  Description
============  =========  =====================================
crc_in        in         register before the beat or byte
data          in         8 bytes (crc32) or 1 byte (crc16)
keep[7:0]     in         valid bytes, crc32 only
crc_out       out        register after the beat or byte
============  =========  =====================================

Checkers
--------

Every checker is a SystemVerilog module in ``dv/checkers``. ``hfh_fifo_chk``
is bound to every ``hfh_fifo`` and ``hfh_ram_chk`` to every RAM wrapper.
``hfh_axis_chk`` is bound to the output of every ``hfh_skid``, and each unit
binds or instantiates it on its own AXI4-Stream ports.

==============  =========================================================
Checker         Assertions
==============  =========================================================
hfh_fifo_chk    no push while full, no pop while empty, known controls,
                count at most ``DEPTH``, ``empty`` equals a zero count,
                a full count sets ``full``, the head word holds until popped
hfh_axis_chk    TVALID known outside reset, TREADY known while TVALID is
                high, TVALID and TDATA, TKEEP, TLAST, TUSER and TID held
                until TREADY, and TKEEP contiguous from byte 0 when
                ``CHECK_KEEP`` is set
hfh_ram_chk     known controls, addresses below ``DEPTH``, and no read and
                write of one address in one 1R1W cycle
==============  =========================================================

``hfh_axis_chk`` takes ``DATA_W``, ``KEEP_W``, ``USER_W``, ``ID_W`` and
``CHECK_KEEP``. Its ``clear`` input disables the hold rules in a cycle where
the stream may be cut by a datapath clear, and is tied low elsewhere. The RAM
wrappers have no reset, so ``hfh_ram_chk`` starts checking on the third edge,
which assumes that the caller holds its reset from time zero.

Verification
------------

The unit tests are in ``dv/unit/common`` and run under Verilator with random
initial state and fixed seeds. Expected values come from Python
(``vectors.py``, with ``zlib``, ``binascii`` and ``reedsolo``) or from a
scoreboard in the testbench, never from the RTL.

================  =============================================================
Test              Contents
================  =============================================================
common_gf         all 65,536 products, and the inverse, power and log tables
                  against ``reedsolo``
common_crc        3,002 frames of 0 to 1,536 bytes in 228,162 beats with every
                  keep pattern against ``zlib.crc32``, and 201,033 CRC-16 steps
                  against ``binascii.crc_hqx``
common_fifo       depths 2, 4, 16 and 64 under random push and pop, clear and
                  reset in mid-traffic, and the first cycle after each
common_skid       full throughput, random backpressure, clear and reset with the
                  slice full, with ``hfh_axis_chk`` on both sides
common_ram        11 single-port and 7 1R1W configurations against a reference
                  array, behavioral
common_ram_macro  the same with ``HFH_ASAP7_MACROS``, every macro kind, and the
                  tile count of every kind
common_rst        asynchronous assertion and release after 2 and 3 edges
common_chk        each planted protocol violation fires its own assertion, and
                  legal traffic fires none
================  =============================================================

All eight tests pass. Yosys maps the wrappers onto the macros' liberty cells
(32 ``fakeram7_256x256`` for the hold store size, 32 ``fakeregfile_128x64``
for 185 x 1,024 bits), which checks the pin names. The macro behavior has been
simulated only against our own models, and no layout or timing run of these
blocks has been made here.
