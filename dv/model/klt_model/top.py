"""Whole-block model.

run() gives the expected memory writes and records of a stream of frames
without faults. The tone grid is carried from frame to frame: each frame is
mapped with the grid built by the frame before, except after the start of
the run, a change of the zone grid, a test sequence or a malformed frame.
Where a test knows that a flush hits a frame while its tone pass runs, or
that a node error loses the grid, it passes those frame counts to run() as
flushed and grid_lost.

For fault runs, where a flush can discard a pass at a point the model does
not know, check the tone bits of the records read back from memory with

    violations = top.lineage(records, results)

records holds the parsed records (dma.parse_record) of consecutive frames
from one start, in frame-count order, and results holds the model's
results of the same frames from run() on the same stream without the
faults. The list is empty when every record names a frame whose pass could
have completed and no later pass certainly completed before the grant. A
frame whose record has the aborted bit clear has completed its pass. An
aborted frame may or may not have, and after a frame with ECC_DATA in its
fault flags the grid may have been lost. A record never names a frame whose
pass ended before the last start, test sequence or zone-grid change. A
START written while a pass runs leaves that pass, so the frame after it is
mapped with the grid of the frame in flight at the START.

    grids = top.lineage_grids(records, results)
    expected = top.remap(result, grids[count], named_frame)

lineage_grids() returns, per frame count, the grid that mapped the frame as
the records describe it (None for no valid grid), rebuilt from the named
frame and the grid that frame was itself mapped with. remap() gives a
completed frame's planes, CRCs and record with that grid.

The noise filter reads each frame's reference from the model's own memory
image, which holds every write of the frames before and the bytes that a
test changes between frames (see run()), so a changed byte shows in the
filtered frame and in its reference CRC check as it would in the block.
"""

import numpy as np

from . import cdiff, color, dma, frontend, green, hdr, ingress, regs, shading, stats, testframe, tnr, tone

FLT_MALFORMED = 1 << 1
FLT_ECC_DATA = 1 << 2
FLT_BUS_ERROR = 1 << 5
FLT_BUS_TIMEOUT = 1 << 6
FLT_REF_CRC = 1 << 12
FLT_READ_ORDER = 1 << 13
FIRST_FRAME_COUNT = 1
PAGE_BYTES = 4096


class ToneGrid:
    """The tone unit's grid in use and the pass that waits to swap in."""

    def __init__(self):
        self.in_use = None
        self.frame = 0
        self.eligible = None
        self.zones = None

    def invalidate(self):
        self.in_use = None
        self.frame = 0
        self.eligible = None

    def grant(self, cfg):
        """Swap in an eligible pass at a grant; a changed zone grid invalidates first."""
        zones = zone_key(cfg)
        if self.zones is not None and zones != self.zones:
            self.invalidate()
        self.zones = zones
        if self.eligible is not None:
            self.in_use, self.frame = self.eligible
            self.eligible = None
        return self.in_use, self.frame

    def passed(self, built, frame_count):
        self.eligible = (built, frame_count)


def zone_key(cfg):
    """The zone grid that the tone unit compares at each grant."""
    tone_cfg = cfg["tone"]
    limits = tone.settings(tone_cfg)
    return (cfg["geom"]["width"], cfg["geom"]["height"], limits["zone_cols"], limits["zone_rows"],
            tone_cfg["zone_w"], tone_cfg["zone_h"])


def pipeline(raw, cfg, grid, lut, tone_grid=None):
    """Luma, chroma, the statistics block and the intermediate planes of one well-formed 12-bit frame.

    raw is the (H, W) frame, or the list of E exposures of a staggered frame.
    tone_grid is the tone grid in use, None for no valid grid. The tone
    unit's 20-bit input is "shaded", its output "pixels", and "tone_built"
    the grid that the frame's pass builds.
    """
    geom = cfg["geom"]
    if isinstance(raw, (list, tuple)):
        exposures = [np.asarray(image, dtype=np.int64) for image in raw]
        merged = hdr.merge(exposures, cfg["hdr"])
    else:
        exposures = [np.asarray(raw, dtype=np.int64)]
        merged = exposures[0]
    linear = frontend.run(merged, cfg["frontend"], geom)
    shaded = shading.run(linear, cfg["shading"], geom, grid)
    pixels, lq, ls, built = tone.run(shaded, geom["bayer"], cfg["tone"], tone_grid)
    planes = after_tone(pixels, cfg, lut)
    planes.update(
        {
            "raw": exposures[0],
            "exposures": exposures,
            "merged": merged,
            "linear": linear,
            "shaded": shaded,
            "tone_lq": lq,
            "tone_ls": ls,
            "tone_grid": tone_grid,
            "tone_built": built,
        }
    )
    return planes


def after_tone(pixels, cfg, lut):
    """Demosaic, colour and statistics of the tone unit's 14-bit output."""
    geom = cfg["geom"]
    greens = green.run(pixels, cfg["green"], geom)
    rgb = cdiff.run(pixels, greens, cfg["cdiff"], geom)
    luma, chroma = color.run(rgb, cfg["color"], lut)
    return {
        "pixels": pixels,
        "green": greens,
        "rgb": rgb,
        "luma": luma,
        "chroma": chroma,
        "stats": stats.block(rgb, cfg["stats"]),
    }


class Memory:
    """Sparse byte memory in 4 KB pages; a byte never written reads as 0."""

    def __init__(self):
        self.pages = {}

    def write(self, address, data):
        data = bytes(data)
        done = 0
        while done < len(data):
            page, start = divmod(address + done, PAGE_BYTES)
            count = min(PAGE_BYTES - start, len(data) - done)
            self.pages.setdefault(page, bytearray(PAGE_BYTES))[start:start + count] = data[done:done + count]
            done += count

    def read(self, address, length):
        out = bytearray()
        while len(out) < length:
            page, start = divmod(address + len(out), PAGE_BYTES)
            count = min(PAGE_BYTES - start, length - len(out))
            block = self.pages.get(page)
            out += block[start:start + count] if block is not None else bytes(count)
        return bytes(out)

    def apply(self, writes):
        for address, data in writes:
            self.write(address, data)


def reference_key(cfg):
    """The registers that frame n - 1 must share with frame n for a usable reference."""
    geom, dma_cfg = cfg["geom"], cfg["dma"]
    return (geom["width"], geom["height"], dma_cfg["format"], dma_cfg["y_stride"], dma_cfg["uv_stride"],
            dma_cfg["y_base"], dma_cfg["uv_base"], dma_cfg["y_base2"], dma_cfg["uv_base2"])


class ReferenceRule:
    """The frame granted before, as far as the reference rule needs it."""

    def __init__(self):
        self.previous = None

    def restart(self):
        self.previous = None

    def decide(self, cfg, sequence):
        """(usable, reason) at the grant of a frame; sequence is None for a live frame, else (id, position)."""
        previous = self.previous
        if not cfg["tnr"]["enable"]:
            return False, "TNR_CTRL.ENABLE clear"
        if not cfg["dma"]["alternate"]:
            return False, "DMA_CTRL.ALTERNATE clear"
        if previous is None:
            return False, "no frame since the last start or recovery"
        if not previous["alternate"]:
            return False, "frame n - 1 granted without alternation"
        if previous["key"] != reference_key(cfg):
            return False, "geometry, format, strides or bases changed"
        if not previous["clean"]:
            return False, "frame n - 1 did not end normally"
        if previous["ref_failed"]:
            return False, "frame n - 1's reference failed"
        both_live = sequence is None and previous["sequence"] is None
        same_sequence = sequence is not None and sequence[1] == 1 and previous["sequence"] == (sequence[0], 0)
        if not (both_live or same_sequence):
            return False, "a test frame on one side only"
        return True, "usable"

    def ended(self, cfg, frame_count, sequence, clean, ref_failed, crcs):
        self.previous = {
            "frame_count": frame_count,
            "alternate": cfg["dma"]["alternate"],
            "key": reference_key(cfg),
            "clean": clean,
            "ref_failed": ref_failed,
            "sequence": sequence,
            "crcs": crcs,
            "bases": dma.write_set(cfg["dma"], frame_count),
        }


class State:
    """What carries from frame to frame in one run of the model."""

    def __init__(self, memory, pokes, aborted, restarted):
        self.tone = ToneGrid()
        self.memory = Memory() if memory is None else memory
        self.rule = ReferenceRule()
        self.pokes = {}
        for records, address, value in pokes:
            self.pokes.setdefault(records, []).append((address, value))
        self.aborted = dict(aborted or {})
        self.restarted = set(restarted)


def run(segments, frame_count=FIRST_FRAME_COUNT, flushed=(), grid_lost=(), pokes=(), aborted=None, restarted=(),
        memory=None):
    """Expected memory writes of every granted frame.

    segments is a list of dicts, each with "beats" (a list of ingress.Beat)
    and optionally "regs" (register writes, offset to value, over the reset
    values), "shading" ((4, 33, 33) gains) and "gamma" (1,024 entries). A
    segment with "test" set holds no beats and stands for one known-answer
    test frame, generated from the committed geometry, Bayer phase and
    TEST_FRAME pattern, staggered when HDR_CTRL.EXPOSURES is above 1.
    Table words among the register writes (offsets from 0x4000) are written
    into the tables, and "shading" or "gamma" replaces a table whole. A
    segment's configuration is the committed set for every frame granted
    from its beats; a segment without one keeps the previous configuration.
    Every segment but the last must end at a frame boundary.

    With TONE_CTRL.STRENGTH above 0 a test segment stands for a sequence
    of two test frames: the first mapped with no grid, the second with the
    first one's grid and checked against EXPECT_*2. The grid is not valid
    after a test sequence.

    Returns one dict per granted frame with the frame count, the checker's
    verdict, the plane rows and writes of a completed frame, the statistics
    block when it is written (else None) and the record. An aborted frame's
    CRCs depend on how much of it reached memory, so its record fields crc_y
    and crc_uv are None and it has no plane writes. The TEST_FRAME fault of
    a failed test frame is raised after its end, so it is in no record's
    fault flags here; test_failed tells that it is raised. grid_valid and
    grid_frame give the tone grid that mapped the frame, and "context" what
    remap() needs.

    flushed holds the frame counts of frames that a flush (a recovery or an
    abort) hits while their tone pass runs, so their passes are discarded.
    grid_lost holds those in which a double-bit error in a node makes the
    grid not valid; their passes are discarded too. Neither changes the
    frame's own result.

    The run starts at a start, so its first frame has no reference. Each
    frame's reference is decided at its grant by the rule of the interface
    specification and read from the memory image (memory, a Memory carried
    over from an earlier run, or a new one). pokes holds (records, address,
    byte): the byte is changed once the record of the frame with that count
    is written. aborted maps the frame counts of frames that a fault aborts
    to their fault flags, or to (fault flags, record status bits); those
    frames write no planes and leave the next frame without a reference.
    restarted holds the frame counts whose grant follows a stop, start,
    recovery or reset that came after the previous grant.
    """
    results = []
    register_image = regs.image()
    grid = regs.shading_reset()
    lut = regs.gamma_reset()
    state = State(memory, pokes, aborted, restarted)
    sequence = 0

    for index, segment in enumerate(segments):
        if "regs" in segment:
            register_image = regs.image(segment["regs"])
            grid, lut = _tables(segment["regs"], grid, lut)
        if "shading" in segment:
            grid = np.asarray(segment["shading"], dtype=np.int64)
        if "gamma" in segment:
            lut = np.asarray(segment["gamma"], dtype=np.int64)
        cfg = regs.decode(register_image)
        geom = cfg["geom"]

        # Generate a test frame in place of the sensor
        if segment.get("test"):
            if segment.get("beats"):
                raise ValueError(f"test segment {index} holds sensor beats")
            kind = cfg["ingress"]["test_pattern"]
            count = cfg["ingress"]["exposures"]
            raw = testframe.exposures(kind, geom["width"], geom["height"], geom["bayer"], count)
            if count == 1:
                frame = ingress.Frame(image=raw[0], lines=geom["height"])
            else:
                frame = ingress.Frame(exposures=raw, lines=geom["height"])
            state.tone.invalidate()
            sequence += 1
            for second in range(1 + cfg["ingress"]["test_pair"]):
                results.append(_frame_result(frame, cfg, grid, lut, frame_count, state, test=True,
                                             test_second=bool(second), sequence=(sequence, second)))
                _tone_faults(state.tone, frame_count, flushed, grid_lost)
                frame_count += 1
            state.tone.invalidate()
            continue

        # Only the last segment may leave a frame open; that frame gets no record
        frames = ingress.split(segment["beats"], geom["width"], geom["height"], cfg["ingress"]["exposures"])
        if frames and frames[-1].incomplete:
            if index != len(segments) - 1:
                raise ValueError(f"segment {index} ends inside a frame")
            frames.pop()

        for frame in frames:
            results.append(_frame_result(frame, cfg, grid, lut, frame_count, state))
            _tone_faults(state.tone, frame_count, flushed, grid_lost)
            frame_count += 1
    return results


def _tone_faults(tone_state, frame_count, flushed, grid_lost):
    if frame_count in grid_lost:
        tone_state.invalidate()
    elif frame_count in flushed:
        tone_state.eligible = None


def _tables(writes, grid, lut):
    """Apply host table words among register writes to the current tables."""
    shading_words = {offset: value for offset, value in writes.items() if 0x4000 <= offset < 0x8000}
    gamma_words = {offset: value for offset, value in writes.items() if 0x8000 <= offset < 0x8800}
    if shading_words:
        grid = regs.shading_from_words(shading_words, grid)
    if gamma_words:
        lut = regs.gamma_from_words(gamma_words, lut)
    return grid, lut


def read_reference(memory, cfg, frame_count):
    """Plane rows of the reference of a frame, as the fetch engine reads them from memory."""
    geom, dma_cfg = cfg["geom"], cfg["dma"]
    size = tnr.row_bytes(geom["width"], dma_cfg["format"])
    y_base, uv_base = dma.reference_set(dma_cfg, frame_count)
    y_rows = [memory.read(y_base + row * dma_cfg["y_stride"], size) for row in range(geom["height"])]
    uv_rows = [memory.read(uv_base + row * dma_cfg["uv_stride"], size) for row in range(geom["height"] // 2)]
    return y_rows, uv_rows


def filtered(planes, cfg, reference):
    """Noise filter output of a frame and whether its reference CRC check fails.

    reference is None for a frame passed through, else (y_rows, uv_rows,
    crcs) with the plane CRCs that the reference frame's record gave.
    """
    if reference is None:
        return planes["luma"], planes["chroma"], False
    y_rows, uv_rows, crcs = reference
    luma, chroma = tnr.run(planes["luma"], planes["chroma"], cfg["tnr"], cfg["dma"]["format"], ref=(y_rows, uv_rows))
    return luma, chroma, (tnr.plane_crc(y_rows), tnr.plane_crc(uv_rows)) != tuple(crcs)


def _aborted_status(entry):
    """Fault flags and record status of a frame that a fault aborts."""
    faults, status = entry if isinstance(entry, tuple) else (entry, None)
    if status is None:
        status = dma.ST_ABORTED
        if faults & (FLT_BUS_ERROR | FLT_BUS_TIMEOUT):
            status |= dma.ST_BUS_ERROR
        if faults & ~(FLT_BUS_ERROR | FLT_BUS_TIMEOUT | FLT_REF_CRC | FLT_MALFORMED):
            status |= dma.ST_RECOVERY
    return faults, status


def _frame_result(frame, cfg, grid, lut, frame_count, state, test=False, test_second=False, sequence=None):
    geom = cfg["geom"]
    dma_cfg = cfg["dma"]
    address = dma.record_address(dma_cfg["meta_base"], frame_count)

    # Decide the reference at the grant
    if frame_count in state.restarted:
        state.rule.restart()
    use_ref, reason = state.rule.decide(cfg, sequence)
    tone_grid, grid_frame = state.tone.grant(cfg)
    grid_bits = dma.grid_status(tone_grid is not None, grid_frame)
    tone_fields = {
        "grid_valid": int(tone_grid is not None),
        "grid_frame": grid_frame & dma.GRID_FRAME_MASK if tone_grid is not None else 0,
        "test_second": test_second,
        "ref_used": int(use_ref),
        "ref_reason": reason,
        "context": {"cfg": cfg, "lut": lut, "test": test, "test_second": test_second},
    }

    # A malformed frame, or one that a fault aborts, is flushed while its pass runs, so its pass is discarded
    if frame.malformed or frame_count in state.aborted:
        if frame.malformed:
            faults, status = FLT_MALFORMED, dma.ST_ABORTED | dma.ST_MALFORMED
        else:
            faults, status = _aborted_status(state.aborted[frame_count])
        status |= grid_bits
        if test:
            status |= dma.ST_TEST_FRAME | dma.ST_TEST_FAIL
        fields = {
            "frame_count": frame_count,
            "status": status,
            "crc_y": None,
            "crc_uv": None,
            "corrected": 0,
            "faults": faults,
            "width": geom["width"],
            "height": geom["height"],
            "exposures": dma_cfg["exposures"],
            "crc_stats": 0,
            "grid_valid": tone_fields["grid_valid"],
            "grid_frame": tone_fields["grid_frame"],
            "ref_used": int(use_ref),
            "ref_failed": 0,
        }
        state.rule.ended(cfg, frame_count, sequence, clean=False, ref_failed=False, crcs=None)
        _poke(state, frame_count)
        return {
            **tone_fields,
            "frame_count": frame_count,
            "malformed": frame.malformed,
            "aborted": True,
            "test": test,
            "test_failed": test,
            "stats": None,
            "crc_stats": 0,
            "writes": [],
            "record": None,
            "record_fields": fields,
            "record_address": address,
            "ref_failed": 0,
            "reference": None,
        }

    planes = pipeline(frame.image if frame.exposures is None else frame.exposures, cfg, grid, lut, tone_grid)
    state.tone.passed(planes["tone_built"], frame_count)

    # Filter against the previous frame's planes as memory holds them now
    reference = None
    if use_ref:
        expected_bases = dma.reference_set(dma_cfg, frame_count)
        if state.rule.previous["bases"] != expected_bases:
            raise RuntimeError(f"frame {frame_count}: the reference set is not the one frame n - 1 wrote")
        reference = (*read_reference(state.memory, cfg, frame_count), state.rule.previous["crcs"])
    luma, chroma, ref_failed = filtered(planes, cfg, reference)
    planes.update({"tnr_luma": luma, "tnr_chroma": chroma})
    tone_fields["context"]["reference"] = reference

    out = dma.run(
        luma, chroma, dma_cfg, frame_count, status=grid_bits, geom=geom, faults=FLT_REF_CRC if ref_failed else 0,
        stats=planes["stats"], test=test, test_second=test_second, ref_used=use_ref, ref_failed=ref_failed,
    )
    out.update(tone_fields)
    out.update(
        {
            "frame_count": frame_count,
            "malformed": "",
            "aborted": False,
            "record_fields": dma.parse_record(out["record"]),
            "planes": planes,
            "ref_failed": int(ref_failed),
            "reference": reference,
        }
    )
    state.memory.apply(out["writes"])
    state.rule.ended(cfg, frame_count, sequence, clean=True, ref_failed=ref_failed,
                     crcs=(out["crc_y"], out["crc_uv"]))
    _poke(state, frame_count)
    return out


def _poke(state, frame_count):
    for address, value in state.pokes.get(frame_count, ()):
        state.memory.write(address, bytes([value & 0xFF]))


def memory_image(results):
    """Sparse byte memory (address to byte) after every frame's writes, in order."""
    memory = {}
    for result in results:
        dma.apply(memory, result["writes"])
    return memory


def run_block(register_writes, frames, shading_grid=None, gamma_lut=None):
    """Expected results for one configuration and a list of input frames.

    Each frame is an (H, W) array of 12-bit codes or a list of
    ingress.Beat (for a malformed frame); all of them form one stream.
    """
    beats = []
    for frame in frames:
        if isinstance(frame, np.ndarray):
            beats.extend(ingress.beats_from_image(frame))
        else:
            beats.extend(frame)
    segment = {"beats": beats, "regs": register_writes}
    if shading_grid is not None:
        segment["shading"] = shading_grid
    if gamma_lut is not None:
        segment["gamma"] = gamma_lut
    return run([segment])


def remap(result, tone_grid, grid_frame=0):
    """The result of a completed frame as it is when tone_grid maps it (None for no valid grid).

    A filtered frame keeps the reference bytes it read in the run; a
    reference frame that is itself remapped is not followed.
    """
    context = result["context"]
    cfg = context["cfg"]
    geom = cfg["geom"]
    shaded = result["planes"]["shaded"]
    pixels, lq, ls, built = tone.run(shaded, geom["bayer"], cfg["tone"], tone_grid)
    planes = dict(result["planes"])
    planes.update(after_tone(pixels, cfg, context["lut"]))
    planes.update({"tone_lq": lq, "tone_ls": ls, "tone_grid": tone_grid, "tone_built": built})
    reference = context.get("reference")
    luma, chroma, ref_failed = filtered(planes, cfg, reference)
    planes.update({"tnr_luma": luma, "tnr_chroma": chroma})
    out = dma.run(
        luma, chroma, cfg["dma"], result["frame_count"],
        status=dma.grid_status(tone_grid is not None, grid_frame), geom=geom, stats=planes["stats"],
        faults=FLT_REF_CRC if ref_failed else 0, test=context["test"], test_second=context["test_second"],
        ref_used=reference is not None, ref_failed=ref_failed,
    )
    out.update({key: result[key] for key in ("frame_count", "malformed", "aborted", "test_second", "context")})
    out.update(
        {
            "grid_valid": int(tone_grid is not None),
            "grid_frame": grid_frame & dma.GRID_FRAME_MASK if tone_grid is not None else 0,
            "record_fields": dma.parse_record(out["record"]),
            "planes": planes,
            "ref_used": int(reference is not None),
            "ref_failed": int(ref_failed),
            "reference": reference,
        }
    )
    return out


def _epochs(results):
    """Epoch number of every frame: a start, a test sequence or a zone-grid change begins a new one."""
    epochs = []
    epoch = 0
    previous = None
    for index, result in enumerate(results):
        zones = zone_key(result["context"]["cfg"])
        test = result["context"]["test"]
        starts_sequence = test and not result["context"]["test_second"]
        after_sequence = index > 0 and results[index - 1]["context"]["test"] and not test
        if index > 0 and (starts_sequence or after_sequence or zones != previous):
            epoch += 1
        epochs.append(epoch)
        previous = zones
    return epochs


def _trace(records, results):
    if len(records) != len(results):
        raise ValueError(f"{len(records)} records for {len(results)} model results")
    epochs = _epochs(results)
    violations = []
    grids = {}
    built = {}

    for index, (record, result) in enumerate(zip(records, results)):
        count = result["frame_count"]
        if record["frame_count"] != count:
            raise ValueError(f"record {index} is of frame {record['frame_count']}, the model's of frame {count}")
        candidates = [n for n in range(index) if epochs[n] == epochs[index]]
        certain = [n for n in candidates if not records[n]["status"] & dma.ST_ABORTED]
        latest = certain[-1] if certain else None
        valid = record["status"] & dma.ST_GRID
        named = record["status"] >> dma.GRID_FRAME_LSB

        # A valid grid names a frame of the same epoch with no completed pass after it
        grids[count] = None
        if valid:
            match = [n for n in candidates if records[n]["frame_count"] & dma.GRID_FRAME_MASK == named]
            if not match:
                violations.append(f"frame {count}: grid of frame {named}, which is no earlier frame since the "
                                  f"last start, test sequence or zone-grid change")
            elif latest is not None and match[-1] < latest:
                violations.append(f"frame {count}: grid of frame {named}, but frame "
                                  f"{records[latest]['frame_count']} completed later")
            elif match[-1] not in built:
                violations.append(f"frame {count}: grid of frame {named}, whose input was malformed")
            else:
                grids[count] = built[match[-1]]

        # Without a valid grid, no pass may have completed since the last node error
        elif latest is not None:
            errors = [n for n in range(latest + 1, index) if records[n]["faults"] & FLT_ECC_DATA]
            if not errors:
                violations.append(f"frame {count}: no valid grid, but frame {records[latest]['frame_count']} "
                                  f"completed its pass")

        # Rebuild the pass of this frame from its input and the grid that mapped it
        if "planes" in result:
            cfg = result["context"]["cfg"]
            built[index] = tone.build(result["planes"]["tone_lq"], cfg["tone"], grids[count])
    return violations, grids


def lineage(records, results):
    """Violations of the tone swap rule in records read back from a fault run (see the module text)."""
    return _trace(records, results)[0]


def lineage_grids(records, results):
    """Frame count to the tone grid that mapped the frame as its record says, rebuilt."""
    return _trace(records, results)[1]
