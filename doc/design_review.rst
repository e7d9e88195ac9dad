Design review
=============

The plan was reviewed by working concrete cases through it: operations that meet on one SB, full tables, errors and
resets in mid-operation, and the budgets. A second review of the plan followed, and the Murphi protocol models added
the PM cases. A review of the landed RTL and testbenches added the RV cases. The plan for video surfaces was
reviewed in the same way before its RTL was written (YR1 to YR3), and a review of its specification against an
independent implementation added YR4. The plan for tile-level partial elimination was reviewed before its RTL was
written (PE1 to PE5), and so were the plans for body compaction (CP1 to CP5) and for the texture read port (TX1 to
TX4), in the sections that follow the table.
Every fix below is part of the microarchitecture document. The tests are entries of the regression list that
``make test`` runs, ``make model`` runs the protocol models, ``make formal`` the proofs and ``make synth`` the
synthesis at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - A read of X passes its hazard check and waits for a slot. A write of X is then accepted and posts B, and
       with no reader on record its body write starts. The read uses the old header over a changing body, or
       fills a slot that a later read hits.
     - data corruption
     - A piece is a registered reader of X from its hazard check until its body fetch ends, and the first commit
       write of X waits for the readers registered before the buffer. A slot allocated while a write of X is in
       flight starts stale.
     - ``hazard_slot_pressure``, ``unit_rd_buf``, ``make model``
   * - DR2
     - A read waits for write W0 of X while W1 of X arrives. W1 marks only existing slots stale. After W0 retires
       the read fills a fresh slot with W0's data, and once W1 retires a new read hits it and returns W0's bytes.
     - data corruption
     - As DR1: a slot allocated while any write of X is in flight starts stale.
     - ``hazard_slot_pressure`` (two writes of X in flight), ``unit_rd_buf``, ``make model``
   * - DR3
     - A slot finishes returning a 2-beat piece while the decoder still writes the rest of the SB into it. A miss
       takes the slot and the late beats land in the new SB's data.
     - data corruption
     - A slot is free only when no piece is attached and its decoder job has finished.
     - ``unit_rd_buf`` (slot reuse while the decoder writes), ``hazard_random_traffic``
   * - DR4
     - One ID holds all 8 slots with data waiting to return. A burst of another ID over two SBs starts returning
       its first SB and waits forever for a slot for the second.
     - hang
     - A burst starts returning only when all its pieces hold slots or it is the oldest unreturned burst.
     - ``hazard_mixed_id_bursts`` and ``unit_rd_buf``, watchdog on
   * - DR5
     - Software zero-fills a header buffer through pass-through to clear a surface. The cached header still
       matches, so the next identical frame is eliminated and memory keeps zeros.
     - data corruption
     - INVALIDATE drops the cached headers and slots of the surfaces in its mask after a global drain. The
       software rule is specified.
     - ``top_invalidate_clear``, ``hazard_frame_mid_traffic``
   * - DR6
     - FRAME changes a surface from RGBA8 to R8 while the RGBA8 commit of SB 1 is in flight. The body slot of R8
       SB 4 overlaps it and the two commits are unordered.
     - data corruption
     - FRAME holds both slave fronts until every unit has drained, then switches the descriptor.
     - ``top_frame_format_change``, ``hazard_frame_mid_traffic``, ``make model``
   * - DR7
     - A commit writes new signatures, then a reset or a body write error skips its header. An identical rewrite
       matches the new signatures and is eliminated, so the old image stays for good.
     - data corruption
     - The header carries the digest of its signatures, and elimination requires the fetched signatures to match
       it.
     - ``top_write_error``, ``top_reset_before_header``, ``unit_commit``, ``make model``
   * - DR8
     - Reset with AXI transactions outstanding: stale responses reach reused IDs, orphaned W beats pair with the
       next AW and the clients hang.
     - hang, data corruption
     - The reset of the block is a reset of its AXI and APB links, and memory keeps what it has written. IDLE
       lets software quiesce first.
     - ``top_reset_mid_traffic``
   * - DR9
     - A 20-beat body replaces a 20-beat body in an S-byte slot. A reset after 8 body beats leaves the old header
       over partly new bytes.
     - requirement missed
     - A body slot of 2S bytes in two halves. The header names the live half and a commit writes the other one.
     - ``top_reset_before_header``, ``top_reset_mid_traffic``, ``make model``
   * - DR10
     - In a display scan every body AR is issued at once, bodies wait about 79 cycles in front of the decoder
       and fill its FIFO, and RREADY drops for all master reads.
     - target missed
     - A body AR waits for FIFO room for all its beats and until the decoder is due to be free by the time the
       body arrives, FETCH_LEAD plus its beats later.
     - ``top_scan_throughput`` (first data 11 cycles after the last body beat), ``unit_hdr_cache_display_lead``
   * - DR11
     - Back-to-back 4 KB RGBA8 bursts close all four buffers together and W idles for about 61 cycles. In R8,
       RG8 and RGB565 the fifth SB of a burst finds no buffer and W hangs.
     - target missed, hang
     - A full buffer closes at once. Only a partial buffer that the current burst will still write stays open.
     - ``top_write_throughput``, ``top_burst4k``, ``unit_wr_front`` (4 KB bursts in R8, RG8 and RGBA16F)
   * - DR12
     - Inverse prediction as ``floor((L + A) / 2) + r`` puts 11 adds on the path to pixel (3,3), which needs 6
       stages and a 15-cycle read latency.
     - timing, target missed
     - Rebuild as ``((L + A + 2r) >> 1) mod 2^N``, six adds deep in 3 stages.
     - ``unit_dec`` (9 cycles from body to first beat), ``formal`` (round trip through the reconstruction),
       ``make synth``
   * - DR13
     - A second partial write to a partly valid beat needs a read-modify-write, so filling an SB in two
       half-strobe passes takes 96 cycles instead of 64.
     - minor
     - WSTRB is the byte write mask of the buffer RAM and is ORed into the valid mask.
     - ``top_split_strobe``, ``unit_wr_front`` (split-strobe fill at 99.8% of cycles)
   * - SR1
     - A read of X fetches the old header with a long latency. A solid write of X has no body, so its signatures
       and header go out at once and it retires with nothing cached. The old header then fills the cache and a
       later read returns the old colour.
     - data corruption
     - The first memory write of every commit, body or signatures, waits while a registered reader of X exists.
       A read counts as registered from the end of its hazard wait until its slot's decoder job has finished.
     - ``unit_commit`` (solid SB held by a registered reader), ``hazard_read_during_write`` (solid write behind a
       slow header read), ``make model``
   * - SR2
     - FRAME moves a surface to new buffers while an accepted read still waits for a slot. The hold ends with no
       write open, the cache and slots are dropped, and the read then fills a slot and the cache from the old
       buffers. A new read hits them.
     - data corruption
     - FRAME and INVALIDATE hold both slave fronts until every read, write and master transaction has finished,
       and drop cached data only then.
     - ``hazard_frame_mid_traffic``, ``make model``
   * - SR3
     - With a 64-beat body FIFO only two 32-beat bodies can be fetched at once, which limits a poorly compressible
       RGBA8 scan to about 69% and a raw RGBA16F scan to about 51%.
     - target missed
     - The body FIFO is 128 beats (8 macros).
     - ``top_scan_throughput_noise`` (90.7% on the noise frame)
   * - SR4
     - Posted bytes of a partial SB stay in a FILL buffer while IDLE is set. Software waits for IDLE, resets, and
       the acknowledged bytes are lost.
     - data corruption
     - IDLE also requires every assembly buffer and commit entry to be free. Software writes FRAME, which closes
       FILL buffers, and waits for IDLE before a reset.
     - ``top_idle_partial``
   * - SR5
     - After a reset the epochs restart. The surface is programmed with a new body base and gets epoch 1 again,
       and an identical write of X matches everything and is eliminated, with nothing ever written at the new
       base. The 8-bit epoch wrap has the same effect.
     - data corruption
     - The header stores the body page, and elimination requires it to equal the active body page.
     - ``top_epoch_after_reset``, ``make model``
   * - SR6
     - A pass-through write has its AW forwarded while its later W beats depend on a read of an SB whose commit
       waits for master W. The read waits for the commit, the commit for W, and W for the read.
     - hang
     - Pass-through writes are cut into parts of at most 16 beats, and all W beats of a part are buffered before
       its AW goes to the master.
     - ``top_passthrough_w_late``, ``top_passthrough``
   * - PM1
     - A read of X registers while the write of X is still in its assembly buffer and waits for it. The first
       write of the commit waits for every registered reader, including this one, so neither can proceed.
     - hang
     - A read registers only when its hazard wait ends, so a read that waits for the write never holds it up.
       The models check the equivalent rule that the first write waits only for readers registered before its
       buffer was allocated.
     - ``hazard_read_during_write``, ``make model``
   * - PM2
     - FRAME changes the format of a surface. A write of X finds a compressed old header of the old format,
       treats it as faulty and writes its body into half 0, the live half. A reset before the new header and a
       FRAME back to the old format leave the old header over the new body, and an identical rewrite of the old
       image is eliminated.
     - data corruption
     - The body goes into the half that the old header does not name whenever the header has a good check code
       and mode. Only a corrupt header selects half 0.
     - ``top_format_change_reset``, ``make model``
   * - RV1
     - The per-surface counters are checked only in the commit-path unit testbench. At the top level only their
       reset values are read, so a wrong SAVED or ELIM after real traffic, or a torn 48-bit SAVED read during
       traffic, would pass.
     - test gap
     - No RTL change. SAVED and ELIM are read over APB after the testsrc2 frame and after its identical repeat and
       compared with the reference model, an unwritten surface must read zero, and SAVED and ELIM are polled
       during both frames and must stay between the model's counts before and after. A carry into the high word
       needs 2^32 saved bytes, so the register testbench drives it between a SAVED_LO read and the SAVED_HI read
       after it.
     - ``top_frame_counters``, ``unit_regs_snapshot``
   * - RV2
     - QoS and the write floor are tested only in the arbiter unit testbench. The top-level test written for
       this found that the floor window was ``WFLOOR.window`` + 1 cycles long.
     - test gap, minor
     - The window closes after ``WFLOOR.window`` cycles. The specification states that a commit AW carries
       the urgency of its grant cycle, which the two-entry AW output queue can place before the AW is offered.
     - ``top_qos_floor`` (display scan beside full-SB writes under AR and AW pressure), ``top_qos_floor_window``
       (AW channel free, so AWQOS pins the window length), ``unit_mst_arb``
   * - RV3
     - The write side's old header read gets SLVERR, so the new body goes to half 0, which can be the live half.
       A reset or a body write error before the new header lands leaves the old header over a partly rewritten
       body, and the SB reads back OKAY with wrong bytes.
     - data corruption
     - A failed old header read is retried once. If the retry fails too, the commit first writes the poisoned
       header and waits for its OKAY before the body. The SB then reads back old, new or SLVERR with zero data.
     - ``top_hdr_read_error_reset``, ``top_hdr_read_error_write_error``, ``top_hdr_read_retry``, ``unit_commit``,
       ``make formal`` (poisoned header first), ``hazard_fault_traffic``, ``make model``
   * - RV4
     - Pass-through reads of another slave ID wait until the return queue is empty, a DRAM round trip at every
       ID switch. Four IDs alternating every 16-beat burst reach 19.6% of the port against 39.4% for one ID.
     - bandwidth
     - Every pass-through read uses master ID 0x30, so memory returns parts in issue order and no part waits at
       an ID switch. The return queue is 128 beats in register-file macros, enough for the round trip.
     - ``top_pt_read_rates`` (100% for one ID and for four IDs), ``top_pt_mixed_reads``, ``unit_rd_buf``,
       ``unit_rd_front``
   * - RV5
     - ``skf_rd_buf`` has 835 lines, past the split limit of about 600 lines of logic, and ``skf_wr_engine``,
       ``skf_hdr_cache`` and ``skf_enc_pack`` are close to it.
     - style
     - Split into ``skf_rd_buf_slot`` and ``skf_rd_buf_pt``, ``skf_wr_engine_bus``, ``skf_hdr_cache_tags`` and
       ``skf_enc_pack_width``, each cut at registers with packed struct ports.
     - ``unit_rd_buf``, ``unit_commit``, ``unit_enc``, the top-level and hazard tests, and an equivalence run of the
       header cache and packer netlists before and after their split (run once, outside the make targets)
   * - RV6
     - Configuration fields are read through ``cfg_field`` rather than as struct members, with no reason at the
       function.
     - style
     - Kept, because Icarus Verilog 13 refuses a member select of a parameter struct in a constant expression.
       The function says so.
     - the Icarus Verilog builds of the unit and top-level testbenches
   * - YR1
     - A full Y-plane SB of a YUV420_8 surface is coded as R8. If the structs carried only the coding format, the
       header would get format 0, fault 3 would then fail every compressed Y SB against format 6 (SLVERR and an
       interrupt on a good image) and elimination would never match. If the checks used the coding format, an R8
       image would pass for the Y plane after the surface is reprogrammed as YUV420_8.
     - requirement missed
     - Every struct carries the 4-bit SB format (surface format and plane bit), and one package function derives
       the coding format, S, T and the solid pixel bytes from it. The header gets the surface format and the plane
       bit, and fault 3 and the elimination compare check both.
     - ``top_frame_nv12_testsrc2``, ``top_frame_p010_testsrc2`` (rewritten identically with no header, body or
       signature beats), ``top_yuv_stale_r8``, ``top_yuv_corrupt_header``, ``unit_commit``
   * - YR2
     - A burst to a video surface is accepted, then SURF_PLANE and FRAME are written before its W beats. Its
       half-valid buffer holds the old descriptor, and if new requests were held only until old buffers retire,
       nothing would close it and the in-order W channel would stop.
     - hang
     - FRAME holds both fronts, stays armed to close the buffers that earlier bursts open later, and applies the
       new descriptors only when every buffer, commit entry, read piece, decoder job, slot and master transaction
       has drained.
     - ``top_yuv_frame_plane_move`` (half-SB burst across the FRAME, cycle watchdog on),
       ``hazard_video_plane_move``
   * - YR3
     - A display burst over old UV SBs waits behind a piece when FRAME moves the plane boundary. Afterwards the
       same (surface, j) names another SB, and an old piece that meets a new write of that key reads the new
       header over its own body address (OKAY with wrong bytes).
     - data corruption
     - Same rule as YR2. The FRAME drain includes read pieces, so no request that captured the old descriptor
       meets one that captured the new.
     - ``top_yuv_frame_plane_move`` (UV reads queued across the FRAME, then writes of the renumbered SBs),
       ``hazard_video_plane_move``
   * - YR4
     - A UV SB's body slot depends on SURF_PLANE, which no header field recorded. After a reset (or 256
       descriptor changes) the epoch repeats, and a plane move gives UV SB j a new slot while its old header,
       signatures and digest still match the same data. The write is eliminated, and the read returns other bytes
       with OKAY.
     - data corruption
     - A UV header keeps ``SURF_BODY - 2*SURF_PLANE`` (modulo 2^28) in body_page, which fixes where the slot of SB
       j starts, and elimination compares it.
     - ``top_yuv_plane_move_reset``, ``unit_commit`` (old UV header with the surface's body page)
   * - PE1
     - An RGBA16F SB with tile 0 coded in 101 bytes and tiles 1 to 15 raw has tiles 4 to 7 and 12 to 15 rewritten
       raw, so its delta mask has four runs, which read 67 body beats in all (79 for a header of sixteen runs). With
       the body FIFO credit taken for the whole SB, a FIFO smaller than that never lets the ARs go, the reader stays
       registered, and later writes of the SB, FRAME and merges stall.
     - hang
     - Body FIFO credit is taken per AR, for that run's beats only, so the FIFO needs room for the longest run
       (at most S/32 beats).
     - ``top_tile_spread_reads`` (reads and merges of the four-run SB and of a crafted sixteen-run header, cycle
       watchdog on), ``top_tile_run_pressure``, ``top_random_reads_tile``, ``unit_dec``
   * - PE2
     - A three-region header H is in memory and the old header read of a full write fails twice. The body goes to
       region 0, which H may make live, and a signature write error or a reset then skips the header and leaves H
       over an overwritten region.
     - none in the built design
     - The commit writes the poisoned header and waits for its OKAY before any body byte, so H is gone from memory
       when region 0 is written. The plan says so for three regions.
     - ``top_tile_hdr_read_error`` (spread SB, double read error, then a reset or a signature write error before
       the header), ``make model``
   * - PE3
     - SB 2 is written with tile_elim set, FRAME clears tile_elim and SB 3 is rewritten into SB 2's region 0, then
       FRAME sets tile_elim again, and SB 2's old header passes every check and reads SB 3's bytes with OKAY. A
       format change A to B to A does the same.
     - data corruption (software rule)
     - A tile_elim change on the same body buffer gives up the image, under the software rule for format changes:
       software zero-fills the header buffer and writes INVALIDATE, or moves the surface to new buffers.
     - ``top_tile_toggle``, ``hazard_tile_toggle``
   * - PE4
     - R8 SBs with every tile flat (one body beat) are rewritten with every tile changed to another flat value. All
       fit, so sixteen one-beat tile bursts replace one beat, SAVED adds 256 - 32*16, and the write credits cap
       R8 near 11% of 32 B a cycle.
     - requirement missed, counter error
     - A partial commit is taken only when its body beats, summed over its tile bursts, are fewer than the full
       commit's ``ceil(sum(L) / 32)``.
     - ``top_tile_beat_rule`` (R8, RGBA8 and RGBA16F, SAVED per the model), ``top_tile_one_pixel``,
       ``unit_commit``
   * - PE5
     - A two-region header as release 1.1 writes it, with one raw tile (length T, raw mask zero), is faulty under a
       rule "two-region, length T without the raw bit", so a surface with tile_elim clear reads SLVERR on a good
       image and merges fill zeros.
     - requirement missed
     - Two-region headers keep "length T means raw", write the raw mask as zero and never read it.
     - every release 1.1 case of the regression, ``top_raw_boundary`` among them, unchanged

Review of the body compaction plan
----------------------------------

The plan for body compaction was reviewed before its RTL was written, against the requirements and the whole
plan: ordinary operation, limits, errors, mode changes and the budgets. Every fix is part of "Microarchitecture",
section "Body compaction", and of the pool sections of "Interface specification".

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - CP1
     - Two RGBA8 SBs of one class retire about 34 cycles apart while the B of a free takes over 60 cycles. Both
       frees read tail p and write entry p, and both B responses move the tail on, to p+2. Entry p+1 still holds a
       block from the previous lap that a live header names, a refill hands it to a new commit and two SBs share
       one block. Frees made one at a time would instead limit commits to one per 63 cycles.
     - data corruption
     - Each class has an issue pointer that a free takes and advances at once. Frees and returned blocks share one
       write ID, so their B responses return in order, and the tail advances in order over entries whose B
       returned OKAY. The ring-full check uses the issue pointer.
     - ``top_pool_cp1_frees`` and ``top_pool_cp1_frees_bp`` (memory latency above the commit interval, block
       invariant at quiescence), ``unit_pool`` (frees of one class back to back over six laps),
       ``pool_distinct_d14``, ``pool_full_d14``, ``make model`` (``skf_commit_pool`` and ``skf_wrpipe_pool``, two
       frees of one class in flight), ``make model-faults`` (a free that takes the tail is reported)
   * - CP2
     - The last entry of a class ring names a block past the pool end. The prefetch discards it, head stops one
       entry short of tail, and the ring never reads as empty. The next SB of the class neither falls back to a
       larger class nor has a refill to wait for, four such SBs fill the assembly buffers, slave W stalls and a
       FRAME drain waits for them.
     - hang
     - A discarded entry is consumed like a handed one. Head advances over it, so a ring of bad entries reads
       empty and the class fallback runs.
     - ``top_pool_cp2_bad_entries`` (bad entries in the middle and at the end of a ring, cycle watchdog on),
       ``top_pool_bad_front`` (bad entries at the front and a ring of bad entries only, discarded at rest),
       ``unit_pool``, ``make model`` (layouts with a bad entry), ``make model-faults`` (a discard that keeps head is
       reported as a deadlock)
   * - CP3
     - An 8-entry ring is on its second lap. The free at position 0 gets SLVERR while position 0 still holds a
       block that a live header names. The tail advances on the B, the refill hands that block to another SB, and
       two SBs share it.
     - data corruption
     - The tail advances only on OKAY. A failed free is written once more to the same entry. A second failure
       raises MST_WR_ERR and POOL_ERR and holds the class's tail, and that free and every later free of the class
       count in POOL_LEAK until a FRAME reprograms the ring.
     - ``top_pool_cp3_free_error`` (SLVERR once and twice on a ring in its second lap, then the ring
       reprogrammed), ``unit_pool`` and ``unit_pool_bp`` (also with four frees of the class in flight),
       ``pool_tail_okay`` (unbounded), ``pool_tail_recover_d14``, ``pool_reprogram_d18``, ``make model`` (free
       write error with its retry and a held tail), ``make model-faults`` (a tail that moves on an error is
       reported)
   * - CP4
     - Compacted surface A is disabled and software returns its blocks to the rings, and an SB of surface B takes
       block Q. A's header buffer is later used by a compacted surface of the same format without a zero-fill. A
       write to the SB whose stale header names Q passes every check and frees Q while B's header names it.
     - data corruption (software rule)
     - Software rule: before the blocks of a given-up compacted image return to a ring, or before its header
       buffer is used with compact set again, software zero-fills those headers and writes INVALIDATE. The block
       invariant lists blocks in software's hands.
     - ``top_pool_cp4_given_up`` (image given up by FRAME, headers zero-filled, INVALIDATE, blocks reused by
       another surface)
   * - CP5
     - compact, tile_elim and elim_en are all set. The header builder can't write both layout bits, so it writes
       the three-region bit clear, the read check compares it against tile_elim, and every compressed SB reads
       SLVERR. Elimination's trust check fails as well, so an identical frame is rewritten in full.
     - requirement missed
     - One effective bit, ``tile_elim && !compact``, held in the active descriptor, is used by the header builder,
       the header checks and elimination.
     - ``top_pool_cp5_tile_elim`` (two-region compacted headers, an identical frame writes nothing),
       ``unit_regs`` (active tile_elim with compact set), ``unit_sig_decide``

Minor findings, each fixed in the plan:

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - finding
     - fix
     - test or run
   * - An old header that is faulty or could not be read names a block that is then outside every place of the
       block invariant.
     - It counts one leak when the new header lands, is logged with cause 1 and raises POOL_ERR.
     - ``top_pool_old_hdr_fail``, ``top_pool_hdr_faults``, ``unit_sig_decide``, ``unit_commit``
   * - A header write error counted two leaks, although the next commit of the SB frees whichever block memory
       names.
     - It counts one leak, and only when the commit took a new block or its old header named one or was faulty.
     - ``top_pool_write_errors``, ``unit_commit``
   * - The W channel budget of a compacted commit has to count the beat of its free.
     - It gives one free beat in about 19 W beats of a half-size RGBA8 commit (about 5%) and an 89% W channel
       cap for incompressible RGBA8.
     - ``top_write_throughput_pool`` and ``top_write_throughput_pool_smptebars`` (99.98% of slave W accepted in
       both), and the same runs with ``+target_dram_pct=60`` (DRAM writes 24.04% and 17.55%)

Found after the RTL landed, each fixed in the RTL and in "Interface specification":

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - finding
     - fix
     - test or run
   * - A FRAME that reprograms a held class through a ring register other than RING_TAIL releases the hold but
       leaves the issue pointer past the tail. The next free writes the entry after the failed one, and its OKAY
       moves the tail over the failed entry, whose stale block a refill then hands out.
     - Reprogramming a class brings its issue pointer back to the tail, or sets both to a written RING_TAIL.
     - ``pool_reprogram_d18``, ``unit_pool`` (RING_SIZE written alone)
   * - The pool raised its idle flag while bad entries already in a queue were still being discarded, so POOL_ERR
       and a head move could follow STATUS.IDLE.
     - IDLE is held low while a bad entry waits at the front of a queue or a refill is wanted.
     - ``top_pool_bad_front``, ``unit_pool``
   * - The drain lets go of HOLD in the cycle in which the FRAME load reaches the pool, so a refill held back by
       HOLD is issued in the load cycle at the old refill pointer, lands in the queue that the load drops, and hands
       out entries outside head and tail (two SBs then share a block).
     - The pool is held through the cycle of the load.
     - ``top_pool_reprogram_refill``, ``unit_pool`` (refills waiting through a load), assertions
       ``a_load_no_refill`` and ``a_slot_window``

Checked with no fault: the header bit budget (block in bytes 22 to 25, body_page, bit 238), no block reused while a
registered reader or a cached or fetched old header names it, same-SB ordering with frees, the case for writing no
poisoned header, blocks returned after body or signature write errors, the class fallback with the read length and
the 4 KB checks, the body FIFO size, the header check timing, compressible RGBA8 bandwidth and scan latency, credits
and room in the ID map, solid, eliminated and merged commits, and rebuilding the rings from the headers after a
reset.

Review of the texture read port plan
------------------------------------

The plan for the texture read port was reviewed before its RTL was written, against the requirements and the whole
plan: ordinary operation, limits, errors, mode changes and the budgets. Every fix is part of "Microarchitecture",
section "Texture read path", and of the texture sections of "Interface specification".

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 12

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - TX1
     - The plan's master port text said that pass-through keeps the slave ID. A display pass-through read on slave
       ID 1 and a texture pass-through read on ID_PT index 1 would then share a master ID. Their R beats go to the
       wrong port and overflow its return queue, and the other read never ends, so IDLE and FRAME hang. The RTL
       already sends every display pass-through read on index 0, so the fault lay in the plan's text.
     - hang (as written)
     - A full read ID map, with display pass-through reads on 0x30 and texture pass-through reads on 0x31 whatever
       the slave ID. Pass-through writes keep the slave ID in the separate write ID space.
     - ``top_tex_pt_both_ports`` (pass-through reads on both ports from every slave ID at once, R data checked per
       port), the assertion in ``skf_mst_arb`` that every master R beat routes to a source with a read outstanding
       on its ID
   * - TX2
     - The interconnect takes one AR in four cycles and display reads wait in every cycle. A texture piece of X is
       a registered reader and its AR never wins. A write of X waits behind it, four such SBs hold every assembly
       buffer, slave W stops while display reads flow, a merge is starved and the write-after-read wait has no
       bound.
     - hang
     - A texture AR that has been presented for TEX_AR_AGE cycles (reset value 16) ranks with display header and
       body reads for its next grant. The aged texture sources take turns among themselves, and a texture turn
       leaves the display sources' turn where it was.
     - ``top_tex_age_floor`` (continuous display reads, one AR accepted in four cycles, texture reads and writes of
       the same SBs, every write's header B within 4,000 cycles of its buffer's close, at most 8 display grants in
       a row), ``unit_mst_arb`` (one texture source aged, two texture ARs aged in the same cycle, and three offered
       a few cycles apart, each grant checked against the rules of "QoS and the write floor": at most one display
       grant between an aged AR and the next texture grant, no source granted twice while another aged AR waits,
       header fetches and body reads alternating, and the bound in grants per AR; ARs back to back at TEX_AR_AGE
       16, 4, 1 and 0 serve all three texture sources), ``unit_mst_arb_aged_three`` (the same with three texture
       ARs aged in the same cycle)
   * - TX3
     - X is in the texture header cache only, with a good header naming half 0. A write's old header read fails
       twice, so the poisoned header and the body go into half 0. The signature write gets SLVERR, the header is
       skipped, and only the display cache drops X. A later texture read hits the stale header and decodes the new
       bytes with the old lengths, returning OKAY with wrong data.
     - data corruption
     - Every change that the write path makes to a header cache entry (the update at retirement, the drop when a
       commit ends without its header, the drop when the poisoned header write fails) goes to both caches.
     - ``top_tex_tx3_two_region``, ``top_tex_tx3_three_region``, ``top_tex_tx3_compacted`` (the sequence read back
       on both ports), ``make model`` (``skf_commit`` and ``skf_wrpipe``), ``make model-faults`` (a drop that
       reaches the display cache only is reported)
   * - TX4
     - The budget gave 0.25 random RGBA8 reads a cycle at 8 B a cycle and about one R beat per read, figures that
       disagree with each other. With header misses each read holds a credit twice and the 8 MSHRs bound it too,
       and a coded tile of about 32 bytes spans 2 beats.
     - budget
     - About 0.25 reads a cycle (16 B) at about 2 master R beats a read with header hits, and about 0.13 reads a
       cycle (8 B) at about 3 with misses.
     - the figures of ``make sim-verilator CASE=tex_random_hits`` and ``CASE=tex_random_misses``, reported beside
       these

Minor findings, each fixed in the plan:

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - finding
     - fix
     - test or run
   * - The opening claim that the display path keeps its figures ignores that both paths share the master's AR and
       R channels.
     - The display figures are claimed with the texture port idle.
     - ``top_tex_display_scan``, the scan and write throughput runs
   * - The write-after-read rule named the body write, but a solid compacted commit has no body write and still
       frees the old block.
     - The rule names the commit's first write: poisoned header, body, first tile burst, or the signatures of a
       solid SB.
     - ``top_tex_pool_reuse``, ``make model``
   * - The master's read limit was left implicit.
     - The interface specification states 48 outstanding reads, 32 for the paths of the first release and 16 for
       the texture path.
     - ``unit_mst_arb``
   * - The ID map did not place the display MSHRs, the write path's reserved MSHR or the refill ID.
     - Display header fetches use 0x00 to 0x07 with the reserved MSHR among them, texture header fetches 0x08 to
       0x0F and ring refills 0x28, so ``num_mshr`` is at most 8.
     - ``top_tex_pt_both_ports``, ``unit_mst_arb``
