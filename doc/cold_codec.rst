Cold codec
==========

The cold codec (``imc_cold``) turns the four 1 KB blocks of a page into LZ4
blocks and back. Each direction has four lanes, one per block, and each lane
works on its own block with its own memories. The compressor takes one byte
position per cycle in every lane, which is 4 B per cycle for the page, and the
decompressor writes at least 4 B per cycle in every lane, which is 16 B per
cycle for the page. The two directions share nothing and can run at the same
time.

A compressed block is an LZ4 block without a frame. A block whose LZ4 stream
is longer than 512 B is stored raw, and a block of zeros is not stored at all.
The stored length is what the mapping entry keeps for the block (0 for a zero
block, 1 to 512 for an LZ4 stream, 1,024 for a raw block).

Compressor lane
---------------

A lane (``imc_cold_cmp_lane``) receives the 16 lines of its block after the
start pulse and stores them in its own copy of the block. The match search
(``imc_cold_cmp_search``) feeds the block one byte per cycle into an 8-byte
window, so position ``p`` sees bytes ``p`` to ``p+7``. Bytes 0 to 7 are loaded
together in the cycle the first line is taken, so position 0 needs no fill
cycles. Every position goes through four stages:

1. Hash. The first four bytes are folded into a 10-bit hash
   (``w ^ w >> 10 ^ w >> 20 ^ w >> 30`` on the little-endian word ``w``). The
   hash table is read at that hash and ``p`` is written there in the same
   cycle, so the read returns the latest earlier position with the same hash.
2. Probe. The candidate is used if it was written during this block and lies
   before ``p``. We read 8 bytes of the block at the candidate.
3. Compare. The 8 probe bytes are compared with the window. Bytes at or past
   position 1,019 never compare equal, which keeps the last five bytes of the
   block literal.
4. Parse. A position outside a match starts a match when its first four bytes
   are equal and it lies at or before position 1,012. The match length is the
   run of equal bytes. A match that runs through all 8 bytes stays open, and
   later positions inside it probe one offset back instead of at their
   candidate, each adding one more byte of the match.

Each position is inserted into the hash table, including the positions inside
a match, and the parse is greedy. The probe of a position three places after a
match start already reads one offset back, so an open match grows by one byte
per cycle and ends at the first differing byte. The position that ends a match
always has its own candidate probe, so a new match can start right after the
last one. For example, on the block ``abcdXabcdYabcd...`` the first ``abcd`` is
literal, position 5 finds position 0 through the hash table, matches
``abcd`` at offset 5 and stops at ``Y``.

The sequences go to the encoder (``imc_cold_cmp_encoder``) through a four-entry
queue, which a sequence skips when the queue is empty and the encoder is
waiting for a token. For every sequence the encoder writes a token cycle (the
token and any literal length bytes), literal cycles of up to 16 bytes that it
reads back from the lane's copy of the block, and a match cycle (the offset and
any match length bytes). It writes the stream into a 512 B output buffer and
counts the full length, also past 512 B. Literals that fall past 512 B are
counted without being read. The final literals are sent as soon as the parse
passes position 1,012 outside a match, because no match can start after that.

Back-to-back blocks
~~~~~~~~~~~~~~~~~~~

A lane can hold two blocks, because the encoder and the stored image of a block
are finished a few cycles after its last position, and a page rate of 4 B per
cycle leaves no room for that. We call the line input and the search the front
of the lane, and the encoder, the output buffer and the output queue its back.
The front takes the next block in the cycle of its last feed step, so at full
rate the first line of a block is taken 1,024 cycles after that of the last. The
positions of the old block still in the search stages are dropped then, which
is safe because its final sequence left at position 1,013. A start that comes
earlier is held until then.

While the back still works on the old block, the front takes only the first
line of the new block (positions 0 to 56). The new block's sequences wait in
the sequence queue, which has 16 entries, and a block of 57 positions yields at
most 14 sequences, one per minimum match. The back takes the new block in the
cycle before its done pulse for the old one, and the front then takes the other
15 lines. The line copy of the block has one half per block, so the raw lines
and literals of the old block are read from one half while the new block is
written into the other. The back keeps the zero and long flags of the old
block, since the search clears them for the new one.

At full rate the back needs at most 50 cycles after the last position, on a
block whose stream passes 512 B only in its last sequence, and the front needs
the second line 56 cycles after the first, so no cycle is lost and a page takes
exactly 1,024 cycles.

Every stream keeps the end-of-block rules of the LZ4 block format. The last
five bytes are literals and the last match starts at least 12 bytes before the
end, so the lz4 library decodes every stored block. A zero block still reports
the length of its stream.

Stored image
~~~~~~~~~~~~

The lane sends each word of the stream as soon as the encoder has written its
last byte, with indices 0 to 7 in order, while the stream is at most 512 B.
Only the final partial word waits until the encoder has finished, and its bytes
past the stream are zero. The consumer writes every word into the block's
region by index, so a later word with the same index replaces an earlier one.

A block becomes raw as soon as its stream is known to be longer than 512 B.
That is known either from the encoder's count or earlier from the search,
which keeps a lower bound of the stream length (one byte per literal and three
per match, for the token and the offset) and flags the block once the bound
reaches 512, because the final token then makes it longer. The lane then sends
the 16 lines of its copy with indices 0 to 15, after any stream words it has
already sent, and the lines replace those words. From then on the encoder
counts the remaining literals without reading them, which leaves the block
copy to the raw lines.

A zero block sends nothing, because its stream is only 14 B and no word of it
is ever full.

For example, a block whose stream reaches 700 B may send stream words 0 to 6
while its first 448 B are written, and then lines 0 to 15. The consumer ends up
with the 16 lines. The exact order is given under Interface.

Decompressor lane
-----------------

A lane (``imc_cold_dec_lane``) looks at the stored length at the start pulse.
A zero block emits 16 zero lines, a raw block passes its 16 words through, and
an LZ4 block goes through the parser and the copy stage.

The parser (``imc_cold_dec_parser``) holds two stored words and reads the
stream through a 16-byte window. In one cycle it takes a token, up to 8
literals and the offset, so a short sequence costs one cycle. It sends the copy
stage chunks of up to 8 bytes in total, literals first and then the start of
the match. Longer literal runs and matches take one chunk per further 8 bytes.
A token with a literal nibble of 15 takes its first length byte in the same
cycle, and every further length byte costs a cycle. A sequence therefore gives
at least 4 B per cycle, which is the rate of a run of minimum matches without
literals.

The window is a register. Each cycle the parser cuts 27 bytes from the stored
words at its read position. A step has one of five sizes: one or two length
bytes, a full chunk of literals, the last literals of the block, or a sequence
with its offset. For each size the parser works out the next window, the next
read position and the count of stream bytes in hand from flops, and the state
and token only pick one of them. The decision whether to take the step comes
last and picks between the stepped values and the unstepped ones, so the decode
starts from flops. A word is therefore parsed from the second cycle after it is
taken, which the two stored words hide except at the start of a block, where it
costs one cycle. The chunk register loads its literal bytes, offset and output
position in every cycle in which a chunk can start, and only its two counts
wait for the whole decode.

The copy stage (``imc_cold_dec_copy``) reads the match source from the history
in the cycle it accepts a chunk and assembles the bytes in the next cycle. The
history is a register file written one finished 8-byte word per cycle, so the
bytes written in the last two cycles are not yet readable. A 16-byte window of
the latest output in flops covers them. A source byte within 16 bytes of the
current output comes from the window or from the chunk's own literals, and an
older one comes from the history. An offset of 8 or less repeats the bytes just
before the match, byte ``i`` of the match reading byte ``i mod offset``. The
remainder comes from a small table of the offsets 1 to 8. For example, a match of 8 bytes at offset 3 after the output ``...xyz`` gives
``xyzxyzxy`` in one cycle. Finished lines go out in order through a two-line
queue, and a chunk is taken only when the queue has room for the line it may
finish.

Malformed streams
~~~~~~~~~~~~~~~~~

The lane ends a block with ``o_dec_error`` in each of these cases:

* A stored length other than 0, 1 to 512 or 1,024.
* An offset of zero, or one that reaches before the start of the block.
* A literal run, a match or the final literals that would write past 1,024 B.
* A stream that ends with fewer than 1,024 B written.
* A stream that ends inside a sequence, or right after a match.
* A match that breaks the end-of-block rules of the format, which means it
  starts after byte 1,012 or ends after byte 1,019 of the block. The last
  sequence must then hold literals only, at least five of them, as the lz4
  library requires. A match followed by an empty final token is one such
  stream.

The checks are made while the lengths are parsed, so a run of 255 bytes stops
at the block size (at byte 1,019 for a match) and never counts on. On an error
the lane makes no further lines, takes all ``ceil(len/64)`` stored words of the
block (at most 32), waits for its queue to drain and then pulses done with
error. Lines that were finished before the error was found may still leave, and
the migration engine must discard the block.

Interface
---------

``NUM_LANES`` is 4, and lane ``b`` handles block ``b`` of the page. A 512-bit
word holds byte ``k`` at bits ``[8k+7:8k]``, and byte ``n`` of an LZ4 stream is
byte ``n % 64`` of word ``n / 64``. Every transfer is a valid/ready handshake
that completes on a clock edge with both high. Per-lane signals are packed
arrays indexed by lane.

.. list-table:: Ports of ``imc_cold``
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_cmp_start``
     - in
     - 1
     - One-cycle pulse, all four compressor lanes begin a page
   * - ``i_cmp_in_valid[b]``
     - in
     - 1
     - Input line valid
   * - ``o_cmp_in_ready[b]``
     - out
     - 1
     - Input line taken
   * - ``i_cmp_in_data[b]``
     - in
     - 512
     - The block's 16 lines in order
   * - ``o_cmp_out_valid[b]``
     - out
     - 1
     - Stored word valid
   * - ``i_cmp_out_ready[b]``
     - in
     - 1
     - Stored word taken
   * - ``o_cmp_out_data[b]``
     - out
     - 512
     - Word of the stored image, a stream word or a raw line
   * - ``o_cmp_out_index[b]``
     - out
     - 4
     - Position of the word in the block's region, where it replaces any
       earlier word with the same index
   * - ``o_cmp_done[b]``
     - out
     - 1
     - One-cycle pulse after the last word is taken
   * - ``o_cmp_len[b]``
     - out
     - 11
     - Full LZ4 length of the block, saturating at 2,047
   * - ``o_cmp_raw[b]``
     - out
     - 1
     - Stream longer than 512 B, the image is the 16 lines
   * - ``o_cmp_zero[b]``
     - out
     - 1
     - All 1,024 bytes zero, the image is empty
   * - ``i_dec_start``
     - in
     - 1
     - One-cycle pulse, all four decompressor lanes begin a page
   * - ``i_dec_len[b]``
     - in
     - 11
     - Stored length, sampled with ``i_dec_start``
   * - ``i_dec_in_valid[b]``
     - in
     - 1
     - Stored word valid
   * - ``o_dec_in_ready[b]``
     - out
     - 1
     - Stored word taken
   * - ``i_dec_in_data[b]``
     - in
     - 512
     - The ``ceil(len/64)`` stored words in order
   * - ``o_dec_out_valid[b]``
     - out
     - 1
     - Output line valid
   * - ``i_dec_out_ready[b]``
     - in
     - 1
     - Output line taken
   * - ``o_dec_out_data[b]``
     - out
     - 512
     - Line of the block
   * - ``o_dec_out_index[b]``
     - out
     - 4
     - Line within the block, 0 to 15 in order
   * - ``o_dec_done[b]``
     - out
     - 1
     - One-cycle pulse after the last line is taken, or after an error
   * - ``o_dec_error[b]``
     - out
     - 1
     - With ``o_dec_done``, the block was malformed

The rules that the migration engine must follow and can rely on:

* A start pulse may always come when every lane of that direction is idle,
  which is from the cycle of its last done pulse on. A start in the first
  cycle after reset is taken.
* The compressor can also take the next page while it finishes the last one.
  Its start may come as soon as every lane has taken all 16 input lines of
  the page it is working on, so before the done pulses. A lane holds such a
  start until its match search has passed the last position of the old
  block (about 70 cycles after its last line at full rate), then takes the
  first line of the new block. It takes the other 15 lines only from the
  cycle of its done pulse for the old block on, so a lane never holds more
  than two blocks. Two starts must not come without every lane taking the
  16 lines of the first page in between.
* A compressor lane sends every word of the old block before its done pulse
  and every word of the new block after it, so the done pulse separates the
  two blocks in the output.
* ``o_cmp_len``, ``o_cmp_raw`` and ``o_cmp_zero`` are valid with the done pulse
  and hold until the lane has finished the stream of its next block.
* Both output queues keep valid and data stable until the word is taken, and
  any amount of back-pressure is allowed on either side.
* The compressor's words must be written into the block's region by index, in
  the order they are taken, and the last word per index is the stored image.
  A compressed block sends indices 0 to ``ceil(len/64)-1`` once each and in
  order. A raw block sends at most 8 stream words with indices 0 upwards in
  order, then its 16 lines with indices 0 to 15 in order. A zero block sends
  nothing. A word with index ``k`` is sent only after input line ``k`` has
  been taken, so the image can overwrite the block's own lines in place.
* The decompressor takes exactly ``ceil(len/64)`` words for any stored length,
  including a malformed one.
* Ready and valid outputs are held low during reset, from its first cycle.

Memories
--------

Arrays over 4,096 bits sit behind ``imc_ram_1r1w``. Each compressor lane has
two copies of its block, because one probe read must return 8 bytes at any
address, and each decompressor lane has two copies of its history for the same
reason.

.. list-table:: Storage per lane
   :header-rows: 1
   :widths: 30 20 50

   * - Array
     - Size
     - Use
   * - Hash table
     - 128 x 80
     - Eight 10-bit positions per row, one masked write per cycle
   * - Hash valid bits
     - 1,024 flops
     - Cleared at the start of every block
   * - Probe copies of the block
     - 2 x 128 x 64
     - Written a byte per cycle, read at a word and the next word
   * - Line copies of two blocks
     - 32 x 512
     - Literals for the encoder and the raw image, one half per block
   * - Sequence queue
     - 16 x 43 flops
     - Sequences from the search to the encoder
   * - Output buffer
     - 2 x 4 x 512
     - Even and odd words of the stream, at most 512 B
   * - History copies
     - 2 x 128 x 64
     - Decompressor output, one word written per cycle

Verification
------------

The testbench ``tb_cold`` drives all eight lanes from vectors that
``dv/unit/cold/cold_vectors.py`` writes, and the same script checks the
compressor's results afterwards. Expected values come from the lz4 package and
from the model in ``dv/unit/cold/cold_model.py``, which is written from this
document and never from the RTL. The package is installed with
``pip install lz4``.

The compressor blocks are all-literal blocks, zero blocks, repeating patterns
with every period from 1 to 64, copies at long offsets, runs of minimum-length
matches, literal runs and matches at the 15 and 255 length boundaries, blocks
whose stream is just below and just above 512 B, and 16 pages from the page
generator. The testbench builds each image from the last word taken per index.
A compressed block must send its indices once each and in order, and a raw
block must send its 16 lines in order after at most 8 stream words. Every
image must equal the model's, byte for byte, and the stream words that a raw
block sent before its lines must equal the start of the model's stream. Every
compressed stream must decode through ``lz4.block.decompress`` and follow the
end-of-block rules. The check also fails when the compressor's streams lack
any offset from 1 to 64, any of the boundary lengths or a length on each side
of 512 B.

The decompressor gets the lz4 library's output, in default and high
compression mode, for the same blocks, streams with every offset from 1 to 64,
long offsets, minimum-length runs and boundary lengths, malformed streams for
each error above, random bytes, and library streams with damaged or cut bytes
whose outcome the model decides. The compressor's stored images of the first
pass are then fed to the decompressor too.

The testbench runs the compressor one page at a time, then all pages back to
back, and then the decompressor, all at full rate, which is where the rates
below come from. Back to back, the next start goes out as soon as every lane
has taken the 16 lines of the page before, and the results must equal those of
the first pass. Then both directions run at once with idle input cycles and
back-pressure on 30% of cycles, the compressor back to back, and six resets are
applied in mid-traffic, each followed by a start in the first cycle after
reset. A cycle
watchdog ends the test on a lane that does not finish. Concurrent assertions
in every module check the handshakes, queue room, the sequence limits of the
format, the chunk and offset bounds and the window selection.

The end-of-block rules have their own malformed streams: a match followed by an
empty final token, one or four final literals after a long or a short match,
and last matches that start at byte 1,013 or 1,014. Two valid streams whose last
match starts exactly at byte 1,012 go through the library and the decompressor.

``make test-cold`` runs seeds 1 to 3 in the simulator and in Verilator. Its part
``test-cold-random`` runs seed 2 again in the simulator with every flop of
``imc_cold`` starting from a random two-state value, and its part
``test-cold-fuzz`` sends 4,000 damaged library streams through the
decompressor in the simulator. ``make test`` runs ``test-cold`` and
``cold-size``.

Results
-------

.. list-table:: Measured results
   :header-rows: 1
   :widths: 44 34 22

   * - Figure
     - Value
     - Make target
   * - Compressor output on 64 generated pages
     - 168,024 B, against 163,928 B from ``lz4.block.compress`` on the same
       1 KB blocks (ratio 1.025, target at most 1.10)
     - ``make cold-size``
   * - The same, against the library on whole 4 KB pages
     - 168,024 B against 153,320 B (ratio 1.096), for information
     - ``make cold-size``
   * - Compression rate, back to back, 16 generated pages each of seeds
       1, 2 and 3
     - 1,024 cycles between the first lines of successive pages, for every
       page of every seed (4 B per cycle, target 1,024 at most)
     - ``make test-cold``
   * - The same for the directed pages
     - 1,024 cycles for every page of every seed
     - ``make test-cold``
   * - Compression one page at a time, start to the last done pulse, the
       same pages
     - mean 1,024.8, 1,025.2 and 1,024.5 cycles, worst 1,027, 1,028 and
       1,026
     - ``make test-cold``
   * - Decompression, groups of four LZ4 blocks, seed 1
     - mean 147.4 cycles per page (27.8 B per cycle), worst 179
     - ``make test-cold``
   * - Slowest decompressor lane (minimum-length matches)
     - 214 cycles per block (4.8 B per cycle)
     - ``make test-cold``

The size target compares blocks with blocks, since the cold layout stores four
independent 1 KB blocks. On whole pages the library also finds matches across
block borders, which no block layout can use, and the margin to 1.10 is then
small.

The rate is the spacing of pages that run back to back. The testbench takes
it as the cycles between the first lines of successive pages, where a page's
first line is taken when the last of the four lanes has taken it. The check of
``make test-cold`` fails when the mean over the generated pages is above 1,024.

One page at a time, a page takes from the start to the done pulses 1,024 cycles
plus the drain of its last block, which is the time from the parse of position
1,013 through the encoder to the last word and the done pulse. Two kinds of
directed block drain for longer, up to 50 cycles. A block whose stream passes
512 B only in its last sequence (the threshold blocks) sends its 16 lines after
the parse has ended. A long literal run that is followed by a match reaching
the end of the block is written only when that match ends, at 16 B per cycle
(the period-256 block). Back to back, the drain overlaps the next page.

Known issues
------------

* A caller that waits for the done pulses before the next start gets up to
  4 cycles more per generated page and up to 50 more on the directed blocks
  described above. The rate of 4 B per cycle needs the early start.
* Built inside the migration engine without the derate of the synthesis flow,
  the decompressor's parser misses the 3.125 ns clock at the slow corner by
  20.1 ps with wire loads, from its token state into its window
  (``make synth-units SYNTH_DERATE=0``, ``imc_migrate``). The codec alone meets
  the clock with 130.0 ps to spare with the derate and 103.6 ps without it, and
  the whole design meets it both ways. Placement and routing have not been run.
* The lz4 library decodes a stream with an offset of zero, which this
  decompressor rejects as the format requires.
