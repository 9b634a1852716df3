# Input checker

from dataclasses import dataclass

import numpy as np

KEEP_LANE0 = 0b0011


@dataclass
class Beat:
    """One sensor beat: two 12-bit pixels, tkeep, tuser[0] and tlast."""

    pixel0: int
    pixel1: int
    keep: int = 0b1111
    sof: bool = False
    last: bool = False

    @property
    def pixels(self):
        return 1 if self.keep == KEEP_LANE0 else 2


def beats_from_image(image):
    """Well-formed beat stream of one frame (H, W) of 12-bit codes."""
    image = np.asarray(image, dtype=np.int64)
    height, width = image.shape
    beats = []
    for row in range(height):
        for pair in range(width // 2):
            beats.append(
                Beat(
                    int(image[row, 2 * pair]) & 0xFFF,
                    int(image[row, 2 * pair + 1]) & 0xFFF,
                    sof=row == 0 and pair == 0,
                    last=pair == width // 2 - 1,
                )
            )
    return beats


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

    image holds the pixels of a well-formed frame. malformed names the
    reason a frame was aborted, and incomplete marks a frame that the
    stream left unfinished, which gets no record.
    """

    image: np.ndarray = None
    malformed: str = ""
    incomplete: bool = False
    lines: int = 0


def split(beats, width, height):
    """Granted frames in stream order, as checked at the buffer output.

    Every SOF is assumed granted and the block is assumed started, with no
    overflow. Beats outside a frame are dropped.
    """
    frames = []
    in_frame = False
    rows = []
    line = []
    short = False

    for beat in beats:
        # Wait for SOF; an early SOF aborts the frame and starts the next
        if not in_frame:
            if not beat.sof:
                continue
            in_frame = True
            rows, line, short = [], [], False
        elif beat.sof:
            frames.append(Frame(malformed="SOF inside frame", lines=len(rows)))
            rows, line, short = [], [], False

        # Check the line length in stream order
        if len(line) >= width:
            frames.append(Frame(malformed="line too long", lines=len(rows)))
            in_frame = False
            continue

        # A lane-0-only beat anywhere makes the line short, whatever its count
        line.extend([beat.pixel0] if beat.pixels == 1 else [beat.pixel0, beat.pixel1])
        short |= beat.pixels == 1
        if not beat.last:
            continue
        if short or len(line) != width:
            frames.append(Frame(malformed="line too short", lines=len(rows)))
            in_frame = False
            continue

        # Close the line and, after line H, the frame
        rows.append(line)
        line = []
        short = False
        if len(rows) == height:
            frames.append(Frame(image=np.array(rows, dtype=np.int64), lines=height))
            in_frame = False

    if in_frame:
        frames.append(Frame(incomplete=True, lines=len(rows)))
    return frames
