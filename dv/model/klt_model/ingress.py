# Input checker

from dataclasses import dataclass

import numpy as np

KEEP_LANE0 = 0b0011

# Stagger store pool size in words, by exposure count
POOL_WORDS = {2: 32768, 3: 16384}


@dataclass
class Beat:
    """One sensor beat: two 12-bit pixels, tkeep, tuser[0], tlast and tdest."""

    pixel0: int
    pixel1: int
    keep: int = 0b1111
    sof: bool = False
    last: bool = False
    dest: int = 0

    @property
    def pixels(self):
        return 1 if self.keep == KEEP_LANE0 else 2


def beats_from_image(image, dest=0):
    """Well-formed beat stream of one frame (H, W) of 12-bit codes."""
    return [beat for line in line_beats(image, dest) for beat in line]


def line_beats(image, dest=0):
    """Beats of each line of one exposure, SOF on the first."""
    image = np.asarray(image, dtype=np.int64) & 0xFFF
    height, width = image.shape
    pairs = image.reshape(height, width // 2, 2).tolist()
    lines = []
    for row in range(height):
        line = [Beat(left, right, dest=dest) for left, right in pairs[row]]
        line[0].sof = row == 0
        line[-1].last = True
        lines.append(line)
    return lines


def most_lines_ahead(exposures, width):
    """Largest offset in lines that the stagger rules allow."""
    return 2 * (POOL_WORDS[exposures] // (width // 2) - 1)


def stagger_slots(height, delays):
    """(exposure, line) in send order: slot t holds line t - delays[e] of each exposure e."""
    order = []
    for slot in range(height + max(delays)):
        for exposure, delay in enumerate(delays):
            if 0 <= slot - delay < height:
                order.append((exposure, slot - delay))
    return order


def staggered_lines(images, delays):
    """Beats of each line of a staggered frame, in send order."""
    lines = [line_beats(image, exposure) for exposure, image in enumerate(images)]
    return [lines[exposure][row] for exposure, row in stagger_slots(len(images[0]), delays)]


def staggered_beats(images, delays):
    return [beat for line in staggered_lines(images, delays) for beat in line]


def line_start(row, width):
    """Index of the first beat of a row in a well-formed stream."""
    return row * (width // 2)


def short_line(beats, row, width):
    """Make a row one pixel short: its last beat keeps lane 0 only."""
    beats = list(beats)
    index = line_start(row, width) + width // 2 - 1
    beat = beats[index]
    beats[index] = Beat(beat.pixel0, 0, KEEP_LANE0, beat.sof, True)
    return beats


def long_line(beats, row, width, extra_pairs=1):
    """Make a row longer: tlast moves extra_pairs beats later."""
    beats = list(beats)
    index = line_start(row, width) + width // 2 - 1
    beat = beats[index]
    beats[index] = Beat(beat.pixel0, beat.pixel1, beat.keep, beat.sof, False)
    extra = [Beat(beat.pixel0, beat.pixel1) for _ in range(extra_pairs)]
    extra[-1].last = True
    return beats[: index + 1] + extra + beats[index + 1 :]


def truncate(beats, row, width):
    """Keep only the first rows of a frame (a frame with fewer than H lines)."""
    return list(beats[: line_start(row, width)])


@dataclass
class Frame:
    """A granted frame as the checker saw it.

    image holds the pixels of a well-formed frame, and exposures the E
    exposures of a staggered one (image is then None). malformed names the
    reason a frame was aborted and at the index of the beat that showed it,
    and incomplete marks a frame that the
    stream left unfinished, which gets no record. lines counts the lines of
    the last exposure.
    """

    image: np.ndarray = None
    malformed: str = ""
    incomplete: bool = False
    lines: int = 0
    exposures: list = None
    at: int = -1


class _Checker:
    """Line, exposure and stagger checks of the frame in progress."""

    def __init__(self, width, height, count):
        self.width = width
        self.height = height
        self.count = count
        self.pool = POOL_WORDS.get(count, 0)
        self.rows = [[] for _ in range(count)]
        self.started = [False] * count
        self.line = []
        self.short = False
        self.dest = None
        self.open_line = False
        self.passed = 0

    def take(self, beat):
        """Check one beat; returns the malformation, "done" at the frame end, or ""."""
        exposure = beat.dest
        last = self.count - 1
        if exposure >= self.count:
            return "exposure index"
        if self.open_line and exposure != self.dest:
            return "exposure change inside a line"

        # Exposure SOF order, and beats of exposures not started or ended
        if beat.sof:
            if exposure and (not self.started[exposure - 1] or self.started[exposure]):
                return "exposure SOF order"
            self.started[exposure] = True
        elif not self.started[exposure]:
            return "beat before its exposure's SOF"
        if len(self.rows[exposure]) == self.height:
            return "beat after its exposure's last line"

        # Line length
        column = len(self.line) // 2
        if len(self.line) >= self.width:
            return "line too long"

        # Stagger rules
        row = len(self.rows[exposure])
        if exposure < last and (row // 2) * (self.width // 2) + column >= self.pool + self.passed:
            return "stagger store overrun"
        if exposure == last and not self.line:
            needed = 2 * (row // 2) + 2
            if any(len(self.rows[earlier]) < needed for earlier in range(last)):
                return "last exposure ahead of a longer one"
        if exposure == last and row % 2 and self.count > 1:
            self.passed += 1

        # A lane-0-only beat anywhere makes the line short, whatever its count
        self.dest = exposure
        self.line.extend([beat.pixel0] if beat.pixels == 1 else [beat.pixel0, beat.pixel1])
        self.short |= beat.pixels == 1
        self.open_line = not beat.last
        if not beat.last:
            return ""
        if self.short or len(self.line) != self.width:
            return "line too short"

        # Close the line and, after line H of the last exposure, the frame
        self.rows[exposure].append(self.line)
        self.line = []
        self.short = False
        return "done" if len(self.rows[last]) == self.height else ""

    def frame(self):
        images = [np.array(rows, dtype=np.int64) for rows in self.rows]
        if self.count == 1:
            return Frame(image=images[0], lines=self.height)
        return Frame(exposures=images, lines=self.height)


def split(beats, width, height, exposures=1):
    """Granted frames in stream order, as checked at the buffer output.

    Every SOF of exposure 0 is assumed granted and the block is assumed
    started, with no overflow. Beats outside a frame are dropped.
    """
    count = max(1, exposures)
    frames = []
    checker = None

    for index, beat in enumerate(beats):
        # Wait for SOF of exposure 0, which also ends a frame early
        starts = beat.sof and beat.dest == 0
        if checker is None and not starts:
            continue
        if checker is not None and starts:
            frames.append(Frame(malformed="SOF inside frame", lines=len(checker.rows[-1]), at=index))
        if starts:
            checker = _Checker(width, height, count)

        verdict = checker.take(beat)
        if verdict == "done":
            frames.append(checker.frame())
            checker = None
        elif verdict:
            frames.append(Frame(malformed=verdict, lines=len(checker.rows[-1]), at=index))
            checker = None

    if checker is not None:
        frames.append(Frame(incomplete=True, lines=len(checker.rows[-1])))
    return frames
