Window storage
==============

The window holds every block from its arrival at the ingress until the
egress has read it. It is built from flip-flops in five slices, each placed
beside the stage that reads it, so a stage only ever talks to its own slice
and to the next one. A block moves from slice s to slice s + 1 while column
pass C_s reads it, and every write of a block goes to wherever that block's
tile is in the tick the write lands. The logical behaviour is the in-place
rule of the interface specification: a read in tick tau sees every write
that landed before tau and none that lands in tau or later. Nothing outside
the window can tell that the storage is sliced.

The numbers below are for the current package constants (L_SOFT = 22,
L_HARD = 11, e_s = 7, 7, 7, 2, so O = 0, 43, 86, 129, 167 and
LAT_TICKS = 214). The RTL takes all of them from the package.

Banks and tiles
---------------

A block is 18 x 18 tiles of 12 x 12 positions. Tile (a, b) holds rows
12a to 12a + 11 and columns 12b to 12b + 11 and is stored in bank
(a + b) mod 18 at address a. A row group a touches address a in every bank,
and a column group b touches address (j - b) mod 18 in bank j, so each
group access reads or writes every bank exactly once. Inside a tile the
positions are kept as [r][c], row r and column c. A column access takes the
transpose, which is wiring, and going between bank order and a group's own
order is a rotation by the group index.

Every slice keeps a small number of buffers, each a full set of 18 banks of
18 tiles. A soft slice picks the buffer of a block from bit 0 of its tag,
which is the slot number modulo 16. The hard plane has five buffers and
keeps a table from tag to buffer, filled when R4's copy of row group 0
lands.

Each tile of each buffer has a resident bit and the tag of the block it
holds. The bit is set when the block's tile arrives and cleared when the
tile is forwarded (or, in slice 4 and the hard plane, after its last use).
A write is applied only to a resident tile whose tag matches the write's
block, so a write that reaches storage already handed to another block is
dropped. In correct operation no write is ever dropped this way, and an
assertion says so.

The top clears the write enables of an aborted pair, so no write-back or
stage-3 update ever reaches a block that was aborted or has left. The hard
plane asserts this for every update and flip it is given. An aborted
block's plane is never read by the egress, so a stray write there would
show at no port, and the assertion is what catches it.

Every tile has its own write enable, and the storage arrays are written so
that synthesis turns each enable into the tile's clock gate. We do not
instantiate the clock-gate wrapper per tile: each of the 10,400 wrappers
becomes a clock domain of its own in the simulator, and the window
testbench built that way came to about 640 MB of generated C++. With the
arrays the whole top with placeholder stages is about 40 MB. ``make synth``
therefore runs the window units with clock gating inferred from the register
enables, with the kit's integrated clock gates allowed for it, and builds the
arrays from registers.

Slices
------

=========  ============  ========  =====================  ====================================
Slice      Module        Buffers   Fields per position    Passes served
=========  ============  ========  =====================  ====================================
1          entry         2         L, W_R (12 bits)       ingress write, C1 (R1 is cut-through)
2, 3       soft          2         L, W_R, W_C (18 bits)  R_s, C_s
4          last          2         L, W_R, W_C (18 bits)  R4 read and copy, late C3 writes
hard       hard          5         ch, d (2 bits)         C4, R5, C5, egress
=========  ============  ========  =====================  ====================================

Slice 1 has no W_C field. R1 reads W_C as zero and C1 writes its W_C into
slice 2, so W_C is always zero while a block is in slice 1, and the forward
sends zero.

The hard plane is one slice for stages 4 and 5 and the egress. Its ports
are 2 bits per position, one ninth of a soft port, so the neighbour wiring
argument still holds, and one plane from R4 to the egress needs five
buffers where a plane per stage would need seven.

Lifetimes
~~~~~~~~~

Times are ticks after 18k for block B(k), tile (a, b). A tile that arrives
in the tick of its predecessor's last read replaces it at the closing edge
of that tick, after the read has captured the old tile.

========  ==============================  =================================  ==============
Slice     Tile arrives (lands)            Last use                           Next occupant
========  ==============================  =================================  ==============
1         a (ingress)                     18 + b (C1 forward)                36 + a
2         25 + b                          61 + b (C2 forward)                61 + b
3         68 + b                          104 + b (C3 forward)               104 + b
4         105 + b, held tiles 93 + a      129 + a (R4), 126 + b (C3)         141 + b or
                                                                             129 + a
hard      130 + a (R4 copy)               214 + a (egress)                   220 + a
========  ==============================  =================================  ==============

Forwarding
----------

C_s reads column group b in tick F. Its read register captures the stored
tiles, which is what stage s must see, and the same register starts the
forward. Into slices 2 and 3 the copy then passes e_s - 1 pipeline
registers at the entrance of the slice and lands in tick F + e_s. Landing
that late is what lets two buffers per slice do: the block two slots behind
takes the tile in the tick that C_(s+1) forwards it. With e_s = 2 the
pipeline is one register. Slice 4 takes the copy straight from C3's read
register and lands it in F + 1, except for a few tiles that wait in hold
registers (see Direct copy into slice 4).

The copy must carry every write of the block that lands in F or later, so
the row write-back of stage s is split by tile, with
delta = (landing tick) - F = a - b + L_SOFT - 18:

==============  ===========================================================
delta           Where the W_R write of tile (a, b) goes
==============  ===========================================================
below 0         slice s storage
0               slice s side register, merged into the forward output
1 to e_s - 1    the copy pipeline register that holds the tile
e_s or more     slice s + 1 storage; at e_s it lands with the copy and wins
==============  ===========================================================

Slice 4 has no copy pipeline, so there every W_R write with delta of 1 or
more goes to its storage, and one with delta = 1 lands with the copy.

In bank j the tile of row group a is b = (j - a) mod 18, so the routing is a
fixed function of the row group and the bank. Column write-backs of stage s
land L_SOFT ticks after the forward, after the copy, and always go to slice
s + 1.

Where a copy waits
~~~~~~~~~~~~~~~~~~

A forwarded tile can land straight in the next slice's buffers, or wait in
storage that is idle at the time, instead of in e_s - 1 pipeline
registers, wherever its place there is free early enough. The freshness
rule is not affected either way, because only the place where a tile waits
changes. Times below are ticks after 18k for tile (a, b) of B(k), with the
current constants.

Slices 2 and 3 are full in every tick. A tile of B(k) lands in slice s + 1
in F + e_s and is forwarded in F + 36 + e_s, and the tile of B(k + 2)
lands in the same place in that tick. Between F and F + e_s the place still
holds B(k - 2), which C_(s+1) forwards in F + e_s, and the other buffer
holds B(k - 1). On the sending side B(k + 2) takes the tile's place in
slice s in tick F. So the six column groups in flight (108 tiles, 279,936
bits at boundaries 2 and 3) have no idle place to wait in. A third buffer
would hold 839,808 bits per slice, and a partial one would hold the same
108 tiles as the pipeline behind a buffer pointer per tile and a second
write port per bank. Neither saves a bit.

Slice 1 and slice 4 do have idle time, at the two ends where a block
changes orientation.

==========  ==================================  =========================  =======================
Boundary    Idle place                          Tiles that still conflict  Bits instead of the
                                                                           pipeline
==========  ==================================  =========================  =======================
1 to 2      slice 1 tile (a, b) from its C1     15 (b - a >= 13), held 1   15 tile registers of
            read in 18 + b until the next       to 5 ticks                 1,728 bits, plus a
            ingress in 36 + a                                              second column read port
3 to 4      slice 4 tile (a, b) from the last   15 (a - b >= 13), held 1   15 tile registers of
            use of B(k - 2) in max(93 + a,      to 5 ticks (35 tile        2,592 bits (38,880)
            90 + b) until 111 + b               ticks, at most 9 at once)
==========  ==================================  =========================  =======================

At boundary 1 to 2 the tiles could stay in slice 1 until 24 + b, but that
takes a second column read of slice 1 in every tick, because C1's read
register, which starts the forward today, is needed by stage 1 at 18 + b.
From the bank parts below, one more read port costs about 3,740 um2 per
bank (2 writes and 2 reads against 2 writes and 1 read), so about
134,800 um2 for the L and W_R arrays of slice 1. The pipeline it would
replace holds 186,792 flip-flops, about 66,400 um2 at the area per bit of
the copy part. We keep the pipeline there.

At boundary 3 to 4 the copy is written into slice 4 straight from C3's
read register, as the next section describes.

Direct copy into slice 4
~~~~~~~~~~~~~~~~~~~~~~~~

Slice 4 writes a forwarded tile of B(k) one tick after C3 reads it, in
105 + b. For 309 of the 324 tiles, B(k - 2) is done with the place by then.
The other 15 are the tiles with a - b > HOLD_SPAN (12 at the current
constants), whose place B(k - 2) keeps until R4 reads its row group a in
93 + a. Each of them waits in a register of its own in
``cyb_window_hold`` and lands in that tick, at the closing edge, after R4's
read has captured the old tile. A tile waits 1 to 5 ticks, and at most 9
wait at once. For example, C3 reads tile (17, 0) in 104, the tile lands
in 110, and R4 reads it in 146.

A held tile lands in the same tick, bank and buffer as a column group of the
direct copy, so each of slice 4's three arrays has a second arrival port.
It reaches only the places that can take a held tile (15 addresses in banks
13 to 17 and 0 to 3, in both buffers), and the store builds no write path
from it to any other tile (``WRITE_REACH``). A held tile's own stage-3 row
write lands in 108 + a, after the tile. The RTL checks at elaboration that
this holds (L_SOFT >= e_3), so the hold registers never take a write.

We decided by area before building it. Each part below was run alone with
``make synth-<part>`` at the slow corner and 480 MHz. The held-port banks
give the extra port three addresses of bank 0, as many as the fullest bank
(bank 17) gets.

=========================================  =======  ==========  ===========  ===========
Part (``make synth-...``)                  Cells    Flip-flops  Area (um2)   Slack,
                                                                             estimate
                                                                             (ps)
=========================================  =======  ==========  ===========  ===========
``cyb_window_copy``, e_s = 7               607,440  280,104     99,528       +140.1
``cyb_window_hold``                        101,327  38,945      16,509       +10.7
``cyb_window_bank_soft_w1r2``              61,865   31,104      13,819       +2.1
``cyb_window_bank_soft_w2r2``              93,851   31,104      17,674       +19.2
``cyb_window_bank_soft_w3r2``              94,014   31,104      19,126       +4.0
``cyb_window_bank_soft_w2r2_held``         67,575   31,104      14,523       +3.8
``cyb_window_bank_soft_w3r2_held``         93,458   31,104      17,928       +8.1
``cyb_window_owner_last``, 1 arrival       20,610   3,240       3,366        +0.9
``cyb_window_owner_last``, 2 arrivals      31,513   3,240       4,411        +3.2
=========================================  =======  ==========  ===========  ===========

Slice 4's L array has one write and two reads with the pipeline, and its
W_R and W_C arrays two writes and two reads. The held tiles add a write port
to each:

=============================  ==============  ===================  =====================
Area (um2)                     Pipeline        Direct copy, second  Direct copy, port on
                                               port on every tile   held places only
=============================  ==============  ===================  =====================
copy pipeline                  99,528          0                    0
hold registers                 0               16,509               16,509
L array (18 banks)             0               69,382               6,332
W_R and W_C arrays (36 banks)  0               52,278               4,567
ownership, second arrival      0               1,046                1,046
total                          99,528          139,215              28,454
=============================  ==============  ===================  =====================

The array rows are the bank parts' differences (w2r2 - w1r2 and w3r2 - w2r2,
times the banks) and, for the confined port, the difference of the held
parts at three addresses for each of the 9 banks that take held tiles, so
they are upper bounds there. A port on every tile costs more than the
pipeline it replaces, mostly because the L array then needs a write
multiplexer on every tile. Confined to the held places it costs under a
third as much, and that is what we built. It saves 71,074 um2 and 241,159
flip-flops (280,104 less 38,945).

Every part meets 480 MHz by the layout estimate. The parts do not time the
direct path itself, from slice 3's read register over the wires between the
two slices to slice 4's tile inputs. Before, the first copy register took
that path with no logic after the wires, and now the array's write
multiplexer follows them within the same tick. Only a placed window would
show that path.

Hard plane
----------

R4 reads L, W_R and W_C of row group a in slice 4 and registers
ch = (L < 0) and d = plane_decision(L, W_R, W_C). The register feeds the
row part of stage 4 and the plane copy, which lands one tick late, in tick
130 + a. The only plane read that can fall in that tick is C4 of tile
(17, 0) in tick 147, so C4's read takes the copy through a bypass.

A stage-3 column write of tile (a, b) lands in tick 126 + b. When
a <= b - 3 this is in or after R4's read of row group a. Slice 4 then
reads the old fields in the landing tick and registers the positions where
the new W_C changes the decision together with the new decision, and the
plane applies them one tick later. No plane read falls in between. For
a = b - 3 the update lands in the same tick as the copy and is applied
after it. A stage-4 correction of the same tile and tick writes the same
value.

Hard stages write d only at the positions they flip. Every plane write is a
per-position mask and value, applied in the order copy, stage-3 update,
flips.

Port budget
-----------

Storage writes and reads per bank per tick at full rate:

=========  ===============================  ======  ==========  ========  =====
Slice      Write sources                    Per     Per bank    Per tile  Reads
                                            bank    and buffer
=========  ===============================  ======  ==========  ========  =====
1          ingress L (clears W_R), R1 W_R   2       1           1         1
2, 3       copy, R_(s-1) W_R, R_s W_R,      4       3           2         2
           C_(s-1) W_C
4          copy, held tiles, R3 W_R,        4       3           2         2
           C3 W_C
hard       R4 copy, C3 update, R4, C4, R5   6       3           2         4
           and C5 flips
=========  ===============================  ======  ==========  ========  =====

Two writes to one soft tile in one tick are always the copy and a W_R
write with delta = e_s (1 in slice 4). The three writes to one buffer of a
slice-4 bank are the copy, a held tile and an R3 W_R write, all of one
block. Two writes to one plane tile are the R4 copy and a
C3 update, or a C3 update and an R4 correction. The reads are C_s and R_s
in a soft slice, R4 and the C3 update read in slice 4, and C4, R5, C5 and
the egress in the hard plane. Every storage array checks its limits with
assertions (writes per bank and buffer, writes per tile).

Flip-flop count
---------------

With 46,656 positions per block:

=========================  ===========  ====================
Storage                    Bits per     Flip-flops
                           position
=========================  ===========  ====================
slice 1                    2 x 12       1,119,744
slices 2 and 3             2 x 2 x 18   3,359,232
slice 4                    2 x 18       1,679,616
hard plane                 5 x 2        466,560
storage total              142          6,625,152
copy pipelines             (2 x 6       466,560
                           stages)
hold registers of slice 4               38,880
read and side registers                 269,568
resident bits and tags                  21,060
total                                   7,421,220
=========================  ===========  ====================

The architecture's estimate is 6.44 Mb (seven soft blocks and six planes).
The storage itself is 3% over it. The copy pipelines come from e_s: each
tick of e_s above 2 costs 31 Kb at the first boundary, whose W_C is zero,
and 47 Kb at the second. A third buffer per slice instead would cost 840 Kb
per slice.

Synthesis
~~~~~~~~~

A whole slice does not fit one synthesis run on the shared 24 GB
development machine. Slice 1 reached 9.8 GB in its fourth minute, the hard
plane 8.5 GB in its tenth, and slice 2 with its tile arrays as black boxes
8.8 GB in its twelfth, and all three were stopped. So
``make synth`` takes the window by parts, at full size, at the slow corner
and 480 MHz, with clock gates inferred from the register enables:

===================  ======  =======  ==========  ======  ===========  ===========
Part                 Count   Cells    Flip-flops  Clock   Slack,       Slack,
                                                  gates   estimate     ideal clock
                                                          (ps)         (ps)
===================  ======  =======  ==========  ======  ===========  ===========
copy, e_s = 7        2       607,440  280,104     0       +140.1       +222.7
hold, slice 4        1       101,327  38,945      2,435   +10.7        +302.0
owner, slice 1       1       15,759   3,240       648     +3.9         +109.1
owner, slices 2, 3   2       22,488   3,240       648     +0.1         +112.6
owner, slice 4       1       31,513   3,240       648     +3.2         +88.7
owner, hard plane    1       68,008   8,100       1,620   +24.6        +35.1
bank, 1 wr 1 rd      18      47,717   31,104      1,944   +3.2         +181.4
bank, 2 wr 1 rd      18      78,986   31,104      1,944   +24.2        +102.8
bank, 1 wr 2 rd      36      62,239   31,104      1,944   +6.1         +210.3
bank, 3 wr 1 rd      36      79,365   31,104      1,944   +11.5        +66.3
bank, 2 wr 2 rd      36      93,804   31,104      1,944   +9.7         +27.3
bank, 1+1 wr 2 rd    18      67,497   31,104      1,944   +15.6        +87.4
bank, 2+1 wr 2 rd    36      93,746   31,104      1,944   +7.8         -12.2
bank, plane ch       18      21,822   12,960      810     +11.6        +159.5
bank, plane d        18      162,891  12,960      810     +0.8         +68.7
slice 1, no arrays   1       840,625  55,335      36      +60.7        +3.6
===================  ======  =======  ==========  ======  ===========  ===========

Each part was run alone (``make synth-<part>``, with the part names of the
Makefile), and Count is the number of such parts in the window. A bank part
is bank 0 of a tile array (``syn/parts``), 864 bits a tile in the soft
slices and 144 in the hard plane, with the other 17 banks tied off. The
plane's d array has six masked writes and four reads. Slice 1 was also run
whole with its two arrays as black boxes (8.5 minutes, 3.9 GB), and that
row includes its owner. It kept 55,335 flip-flops where the parameters give
65,568. Synthesis dropped the side registers of the odd banks, where a
stage-1 row write never lands in the forward tick, and merged the tags of
each row of tiles, which the ingress always writes together. The read path
of a bank part is timed from its address ports to its data ports with the
boundary budgets, so it leaves out the address arithmetic in front of the
array and the rotation behind it, which only a whole slice would time.

In the banks with 1+1 and 2+1 writes, the last write port reaches only the
places of slice 4 that take held tiles (three addresses of the bank).

The store writes tile by tile. Each tile merges, in port order, the ports
whose buffer and address match it, starting from its own word. Written port
by port instead, with the array indexed by each port's address, synthesis
put a read multiplexer over the whole bank in front of every write port.
That path set the worst ideal-clock slack of the plane's d bank at -62.0 ps
and of the soft banks with two or three writes. Every row above is from the
tile-by-tile store. The worst ideal-clock path of each bank part is now a
read, from the address ports through the read multiplexer to the data
ports. Its selects fan out to every bit of a tile, and synthesis leaves
their buffering to layout.

Taken together, the synthesized parts and the parameters give the window
7,411,508 flip-flops against the architecture's 6.44 Mb, 15% over it:

=========================================  ==========  ==============
Group                                      Flip-flops  Source
=========================================  ==========  ==============
tile arrays                                6,625,152   parameters
slice 1 without its arrays                 55,335      synthesis
copy pipelines                             466,896     synthesis
hold registers of slice 4                  38,945      synthesis
ownership tables of slices 2 to 4, plane   17,820      synthesis
read and side registers of slices 2 to 4,  207,360     parameters
plane
total                                      7,411,508
=========================================  ==========  ==============

The copy pipelines are 186,792 at the first boundary, where slice 1 sends
W_C as zero, and 280,104 at the second. Every bank part holds the
flip-flops that the parameters give for its tiles. The read registers of
the other slices come from the parameters because no other slice finished.
The copy pipelines are 48% of the excess over 6.44 Mb, and the arrays
themselves 19%.

Ports
-----

Every slice runs on the gated pipeline clock and the internal datapath
reset. Tiles use ``cyb_window_pkg::tile_llr_t`` and ``tile_ext_t``
(``[r][c]`` of 12 x 12) and ``tile_bit_t``. Bank-ordered buses have 18
entries, entry j being bank j. A write-back port has the stage's ``ctl_o``,
a row enable (``wr_o`` and not aborted) and a column enable (also not a
chain start), so the ring's aborted bit is applied by the top. ``live_i``
is the ring's ``live_o`` and is used by assertions only.

cyb_window_entry (slice 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  ===  ===========================  ====================================================
Port               Dir  Type                         Meaning
=================  ===  ===========================  ====================================================
``row_valid_i``    in   1                            a real row group in this tick
``row_group_i``    in   ``group_t``                  its row group
``row_tag_i``      in   ``tag_t``                    its slot tag
``row_llr_i``      in   ``half_llr_t``               the row group's LLRs
``live_i``         in   ``logic [15:0]``             live bit per tag
``ctl_i``          in   ``ctl_t``                    stage 1 read control of this tick
``rd_ctl_o``       out  ``ctl_t``                    registered, to stage 1
``rd_llr_o``       out  ``llr_t [11:0][431:0]``      registered stage 1 input
``rd_ext_o``       out  ``ext_t [11:0][431:0]``      registered W_other (column W_R, row zero)
``wb_ctl_i``       in   ``ctl_t``                    stage 1 ``ctl_o``
``wb_row_en_i``    in   1                            write the row part
``wb_ext_i``       in   ``ext_t [11:0][431:0]``      stage 1 ``ext_o``
``fwd_o``          out  ``fwd_t``                    forward to slice 2
=================  ===  ===========================  ====================================================

cyb_window_soft (slices 2 and 3) and cyb_window_last (slice 4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft slice takes the parameter ``COPY_TICKS``, which is e_s of the
boundary it receives from. The last slice has no copy pipeline and no
parameter.

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``fwd_i``              in   ``fwd_t``                    forward from the previous slice
``live_i``             in   ``logic [15:0]``             live bit per tag
``prev_wb_ctl_i``      in   ``ctl_t``                    previous stage ``ctl_o``
``prev_wb_row_en_i``   in   1                            its row enable
``prev_wb_col_en_i``   in   1                            its column enable
``prev_wb_ext_i``      in   ``ext_t [11:0][431:0]``      its ``ext_o``
``ctl_i``              in   ``ctl_t``                    this stage's read control
``rd_ctl_o``           out  ``ctl_t``                    registered
=====================  ===  ===========================  ================================================

The soft slice adds:

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``rd_llr_o``           out  ``llr_t [11:0][431:0]``      registered stage input
``rd_ext_o``           out  ``ext_t [11:0][431:0]``      registered W_other
``wb_ctl_i``           in   ``ctl_t``                    this stage's ``ctl_o``
``wb_row_en_i``        in   1                            its row enable
``wb_ext_i``           in   ``ext_t [11:0][431:0]``      its ``ext_o``
``fwd_o``              out  ``fwd_t``                    forward to the next slice
=====================  ===  ===========================  ================================================

The last slice adds:

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``dec_row_o``          out  ``half_bit_t``               registered R4 decisions, row part of stage 4
``copy_o``             out  ``plane_copy_t``             R4 copy to the hard plane
``update_o``           out  ``plane_update_t``           stage-3 update to the hard plane
=====================  ===  ===========================  ================================================

cyb_window_hard (hard plane)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===  ===========================  ================================================
Port                   Dir  Type                         Meaning
=====================  ===  ===========================  ================================================
``copy_i``             in   ``plane_copy_t``             from slice 4
``update_i``           in   ``plane_update_t``           from slice 4
``live_i``             in   ``logic [15:0]``             live bit per tag
``ctl4_i``             in   ``ctl_t``                    stage 4 read control (C4 column part)
``dec_col4_o``         out  ``half_bit_t``               registered, column part of stage 4
``ctl5_i``             in   ``ctl_t``                    stage 5 read control
``rd_ctl5_o``          out  ``ctl_t``                    registered, to stage 5
``dec5_o``             out  ``logic [11:0][431:0]``      registered stage 5 input
``wb4_*``, ``wb5_*``   in                                hard write-backs: ``ctl_o``, row and column
                                                         enables, ``flip_o``, ``flip_val_o``
``egress_ctl_i``       in   ``ctl_t``                    the row group that leaves
``plane_ch_o``         out  ``half_bit_t``               combinational, captured by the egress
``plane_d_o``          out  ``half_bit_t``               combinational
=====================  ===  ===========================  ================================================

Bundles
~~~~~~~

``fwd_t`` carries a column group in bank order: ``valid``, ``tag`` of the
forwarded block, ``group`` (the column b), and per bank the resident bit and
the L, W_R and W_C tiles. ``plane_copy_t`` carries ``valid``, ``tag``,
``group`` (the row a) and per bank the d and ch tiles. ``plane_update_t``
carries ``valid``, ``tag``, ``group`` (the column b) and per bank a mask
and the new d.

The window needs from the descriptor ring only ``stage_ctl_o``,
``aborted_o``, ``live_o`` and ``egress_ctl_o``, and from the ingress its
``row_*`` outputs. A stage's read of slot n uses tag n mod 16 for the row
part and tag n - 1 for the column part.

Verification
------------

The window has no data testbench of its own in the repository. An early
testbench with a model of the in-place rule was run while the window was
designed, but it was not kept, so it is not part of ``make test`` and was
not run after slice 4 took the copy directly. The window's data paths are
checked by the top-level tests, which compare every output bit with the
reference model, and its schedule and budgets by the proofs below.

The direct copy into slice 4 is checked by the ``window_slice4`` proof and
its simulation twins, which also count the ticks in which held tiles land,
and by the top-level tests, which compare every output bit with the
reference model.

A top-level bring-up run with placeholder soft stages (latency-correct,
writing W = 0) and both hard stages disabled over APB checks that every
output row is the sign of its LLRs, at full rate and with 30% input gaps.
