Hold store
==========

The hold store (``hfh_hold_store``) keeps packet bytes and suspect rows in one
8,192 x 256-bit single-port memory behind ``hfh_ram_sp``, which maps onto 32
``fakeram7_256x256`` macros. A memory word holds four beats, beat ``i`` of a word in
bits ``[64i +: 64]``. The store knows nothing of sequences. The ordering part of
``hfh_hold`` hands it handles and tells it what to keep, release and free.

Memory is managed in pages of 8 words (32 beats, 256 bytes), so there are 1,024 pages.
A packet of up to 192 beats takes at most 6 pages and a suspect row of 47 words takes 6
pages. The memory is given out one page at a time from a free list and never searched.

Pages
-----

The free list is a FIFO of page numbers in an ``hfh_ram_1r1w`` of 1,024 x 10 bits, with
a counter of pages never handed out since the last reset. A pop takes the counter while
it is below 1,024 and the FIFO otherwise. Reset and ``clear`` zero the counter and empty
the FIFO, which returns every page to the free list in one cycle.

Each writer holds one spare page taken from the free list in advance, so a new page
never waits for the free list. A packet's pages form a chain through a link table
(``hfh_ram_1r1w``, 1,024 x 10 bits). The link of a page is written in the cycle the
writer writes the first word of the next page, by the same access that wins the memory
port, so the link table has one writer per cycle. A chain is known by its head page and
its beat count. Suspect rows keep their page numbers in flops (64 rows of 6 pages), so a
row can be read by word.

A freed chain is walked from its head, one page every 2 cycles, and each page is pushed
into the free FIFO. Freeing is never on a throughput path, because the store fills at no
more than 0.12 pages per cycle.

``hold_free_words`` is 8 times the number of free pages, spare pages included. It falls
by 8 when a writer puts a page on a chain and rises by 8 when the freer returns one.

Writers
-------

There are six writers: a gatherer per source (lines 0 to 3 and ``hfh_fix``) and the
suspect writer. A gatherer collects four beats into a word and moves the word into a
2-word queue, which waits for the memory port while the next word is collected. The
last beat of a packet closes a partial word. The gatherer also counts the packet's beats
and keeps the last beat's ``keep``. Every other beat is stored as full, so a source beat
that is not last must have ``keep`` 0xFF.

A gatherer writes a packet from its first beat, before its decision is known. The
packet's head page, word count and state form the current record. Once the last beat is
written, the record moves to a finished record, and the gatherer starts the next packet.
Decisions wait in a 2-entry queue and pair with the oldest undecided record:

* ``keep`` 1 binds the handle to the record. A bound finished record asks to finish.
* ``keep`` 0 marks the record dropped, and its chain is freed when it finishes.

Finishing is granted to one gatherer per cycle. A granted record of a kept packet writes
the handle table (``hfh_ram_1r1w``, 1,024 x 27 bits of head page, beat count, last
``keep`` and a failed bit) and pulses ``st_done``, so ``st_done`` needs no queue. The
decision of a line packet must arrive before the line's next packet ends, because a
gatherer holds one finished record. ``fix_beat_ready`` is low while the fix gatherer's word queue is full or
both of its records hold finished packets, and it is driven from flops and ``clear``
only.

When a gatherer needs a page and holds no spare while the free list is empty, the packet
fails. Its later beats are counted but not stored, its pages are freed when it finishes,
and a kept packet is reported with ``st_done_ok`` 0. A line beat is therefore never lost
while a page is free, apart from the spare pages held by the other writers (at most 5).

Memory port
-----------

The port (``hfh_hold_store_port``) arbitrates the requesters and contains the memory
itself. Every grant is one-hot, so the address, data and page controls of the access
are an AND-OR of the requesters. One access per cycle is granted in a fixed order:

#. the pending words of lines 0, 1, 2 and 3, in that order
#. the release reader
#. the fix gatherer, suspect reads and suspect writes, in round robin order

.. list-table:: Bandwidth, words per cycle
   :header-rows: 1

   * - Requester
     - Demand
     - Guaranteed
   * - Lines 0 to 3 at line rate (0.434 beats per cycle each)
     - 4 x 0.109 = 0.434
     - all
   * - Release at one beat per cycle
     - 0.25
     - all (0.566 left after the lines)
   * - Fix gatherer at one beat per cycle
     - 0.25
     - shares 0.316 with the suspect traffic
   * - Suspect reads (``hfh_fix``, 8 columns per cycle)
     - 0.25
     - as above
   * - Suspect writes (``hfh_syn``, one beat per cycle)
     - 0.25
     - as above

The sum of every demand is 1.43 words per cycle. The lines and the release together use
0.684, so they always run at their rates. The three backpressured requesters share the
rest in round robin order, which gives each at least 0.105 words per cycle when all are
busy. A line gatherer waits at most 3 cycles for the port, plus the time to refill its
spare page, while its next word needs at least 7 cycles to collect, and its queue holds
two words.

Release
-------

``st_rel_valid`` starts a release when the reader has no release waiting to start. The
handle is looked up in the handle table and in the gatherers. A handle that a gatherer
still holds (queued decision, current or finished record) is followed: the reader reads
word ``w`` only after the gatherer has written it, so the read never overtakes the
writer, and it takes the beat count and last ``keep`` when the record finishes. The
gatherer's answer is registered in the reader, which keeps the handle compares off the
memory port path and puts the reader one cycle behind the writer. The
handle table entry being written by a finish in the same cycle is taken from the finish
itself.

Words are read into a 4-word buffer as long as it has room, including reads in flight,
and leave as beats through an ``hfh_skid`` on the hold lane. ``hold_beat_first`` and
``hold_beat_last`` mark beat 0 and the last beat, every beat but the last has ``keep``
0xFF, and the last has the stored ``keep``. The reader reads the link of its page ahead
of the page end, so the release runs at one beat per cycle across pages. The next
release is looked up while the current one is read.

A packet that fails while it is being released ends with one extra beat that has
``keep`` 0x00 and ``last`` set, so the hold lane sees a truncated frame. The reader stops
reading when the failure shows and sends that beat after the packet's ``st_done``.

Suspect rows
------------

``hfh_syn`` writes a row as beats 0 to 184 with ``sus_wr_last`` on beat 184. The suspect
writer gathers them into 47 words like a line gatherer and pulses ``sus_done`` after the
last word is written. A row that runs out of pages is dropped (``sus_done_ok`` 0) and its
pages are freed. ``sus_free`` returns a row's pages. A free of a row that is still being
written takes effect after its last beat.

A read takes ``sus_rd_row`` and ``sus_rd_word`` into a 2-entry request FIFO and returns
the word on ``sus_rsp`` in request order. Word 46 holds columns 1,472 to 1,477 in its
low 48 bits, and the rest of it is undefined.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``st_rel`` handshake to ``hold_beat_valid`` of the first beat, packet written,
       reader idle, port free
     - 6
   * - ``sus_rd`` handshake to ``sus_rsp_valid``, port free
     - 3
   * - Last source beat to ``st_done``, port free, decision known
     - 3
   * - ``st_free`` handshake of a stored handle to its first page back in the free list
     - 5
   * - ``sus_free`` of a stored row to its first page back, freer idle
     - 2

Each cycle the release reader waits for a line write adds one cycle. Every macro output
(memory, link table, handle table, free FIFO) is registered before it is used.
``hold_store_smoke`` measures the first row and the release rate (191 cycles from the
first to the last beat of a 192-beat packet, and the next release's first beat in the
cycle after). The other rows are counted from the RTL and not measured.

Ports
-----

Every port of the store, with ``clk``, ``rst_n`` and ``clear``. Buses of the five
sources put source g at bit g or at ``[g*W +: W]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``src_beat_valid`` ``src_beat_data`` ``src_beat_keep`` ``src_beat_first`` ``src_beat_last``
     - in
     - 5, 5 x 64, 5 x 8, 5, 5
     - Beat streams of the five sources. Lines 0 to 3 cannot be stalled. Source 4
       transfers only while ``fix_beat_ready`` is high.
   * - ``fix_beat_ready``
     - out
     - 1
     - The fix gatherer can take a beat. Never depends on ``src_beat_valid``.
   * - ``src_dec_valid`` ``src_dec_keep`` ``src_dec_handle``
     - in
     - 5, 5, 5 x 10
     - One decision per packet of a source, in packet order. ``keep`` 0 drops the
       packet's beats. A decision may arrive before, during or after the packet's beats.
   * - ``st_done_valid`` ``st_done_handle`` ``st_done_ok`` ``st_done_beats``
     - out
     - 1, 10, 1, 8
     - A kept packet is completely written (``ok`` 1, its beat count), or it could not
       be stored (``ok`` 0, its pages are already free).
   * - ``st_free_valid`` ``st_free_ready`` ``st_free_handle``
     - in, out, in
     - 1, 1, 10
     - Return a handle's pages. A handle still being written or read is freed when it
       finishes.
   * - ``st_rel_valid`` ``st_rel_ready`` ``st_rel_handle``
     - in, out, in
     - 1, 1, 10
     - Start reading a handle out on the hold lane. A release does not free the handle.
   * - ``st_rel_first``
     - out
     - 1
     - The first beat of a release is accepted by the hold lane.
   * - ``hold_beat_valid`` ``hold_beat_ready`` ``hold_beat_data`` ``hold_beat_keep`` ``hold_beat_first`` ``hold_beat_last``
     - out, in, out
     - 1, 1, 64, 8, 1, 1
     - Released beats, the same beats as written.
   * - ``sus_wr_valid`` ``sus_wr_ready`` ``sus_wr_row`` ``sus_wr_data`` ``sus_wr_last``
     - in, out, in
     - 1, 1, 6, 64, 1
     - Suspect row writes, beats 0 to 184 of one row in order.
   * - ``sus_done_valid`` ``sus_done_row`` ``sus_done_ok``
     - out
     - 1, 6, 1
     - A row is stored, or it was dropped because the memory was full.
   * - ``sus_free_valid`` ``sus_free_row``
     - in
     - 1, 6
     - Return a row's pages.
   * - ``sus_rd_valid`` ``sus_rd_ready`` ``sus_rd_row`` ``sus_rd_word``
     - in, out, in, in
     - 1, 1, 6, 6
     - Read word w (columns 32w to 32w + 31) of a stored row.
   * - ``sus_rsp_valid`` ``sus_rsp_data``
     - out
     - 1, 256
     - Read data in request order, column 32w in bits 7:0.
   * - ``hold_free_words``
     - out
     - 14
     - Free words of the memory.

Rules for the user
------------------

The store relies on the following. ``hfh_hold_store_chk`` asserts the rules on held
handshakes, on ``keep`` and on reading stored rows, and the user must keep the others.

* ``st_rel`` and ``st_free`` name a handle whose ``src_dec`` with ``keep`` 1 was
  given in an earlier cycle. A freed handle is not released, and a handle is freed once.
  A release or free may still meet a handle whose packet failed before ``st_done``
  reached the user: the release then sends only the empty last beat, and the free
  returns nothing.
* A handle number is given to ``src_dec`` again only after its ``st_done``, its accepted
  ``st_free``, and the ``hold_beat_last`` handshake of every release of it. The reader
  compares handles while it reads, so an old and a new packet under one number would be
  confused.
* The valid, handle, row and data of ``st_free``, ``st_rel``, ``sus_wr`` and ``sus_rd``
  are held until ready.
* A row is not written again before its ``sus_done``, and only stored rows are read. A
  row is freed only after every read of it has been answered. A row written again after
  ``sus_free`` waits at its first word until the free is done.
* A source packet has at most 255 beats, and every beat but the last has ``keep`` 0xFF.

``st_free`` waits inside the store while its handle is in a gatherer's decision queue,
and it uses the handle table read port only in cycles without an ``st_rel``, so
``st_free_ready`` does not depend on the other ports.

Reset
-----

``rst_n`` and ``clear`` return every control state to reset in one cycle: no chain,
no bound handle, no stored row, every page free. The RAMs keep their contents, which
nothing reads before it is written again. ``fix_beat_ready``, ``st_rel_ready``,
``st_free_ready``, ``sus_wr_ready`` and ``sus_rd_ready`` are low during either and in
the first cycle after. The line
gatherers keep their words in flops that take a beat in the first cycle after a reset,
because a line cannot wait.

Verification
------------

The bound checker ``hfh_hold_store_chk`` asserts the held handshakes of ``st_free``,
``st_rel``, ``sus_wr``, ``sus_rd`` and the hold lane, known controls, every ready low in a
clear and in the first cycle after a clear or ``rst_n``, that no page is on two chains,
that free pages plus pages on chains is 1,024, that the reader never reads a word its
writer has not written, and that no gatherer loses a beat or a decision. ``hfh_fifo_chk``
and ``hfh_ram_chk`` are bound to its FIFOs and RAM wrappers as everywhere else.

The test ``hold_store_smoke`` in ``dv/unit/hold_store`` is a designer smoke test, not
the unit testbench of ``hfh_hold``. Its expected values come from a scoreboard in the
testbench, which keeps every beat it sends. It runs in four phases on one seed:

* four lines at line rate and the fix source with backpressure for 40,000 cycles, with
  decisions before, during and after the beats, 25% of kept packets released straight
  after their decision (so the reader follows the writer), frees while writing and
  while reading, second releases, suspect rows written, read by word and freed, then
  everything freed and ``hold_free_words`` back at 8,192
* the same traffic without frees until 20 packets are refused, then everything freed
* a 16-cycle ``clear`` in mid-traffic, traffic from the first cycle after it, and the
  free count checked after the clear and at the end
* two 192-beat packets released back to back into a sink that is always ready, with the
  release latency and rate checked

The fill phase also releases packets that then fail, which ends them with the empty
beat. Seeds 3, 5, 9, 21 and 33 were run by hand besides the default seed 11, and all passed.
The test does not drive lines faster than line rate, nor the bandwidth limits of the
shared memory port.
