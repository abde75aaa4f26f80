#!/usr/bin/env python3
"""Split the AXI traffic of a scene frame by cause, from the trace of a scene test.

The trace (+SCENE_TRACE) holds one line per read burst (R), write burst (W,
with the number of beats that left memory unchanged and of beats with no
strobes), tile beat (T) and HiZ answer (A), in cycle order, between the marks
"clear" and "flushed". Each tile write-back also has a line (B) at its first
cycle with the format each block was written in, the best format its contents
allow and whether it changed. A block's written format comes from its
strobed chunks, and the beats with no strobes count only as bus bytes. Just
before "flushed" every tile has a line (S) with the block states of its
metadata entry, against which the last written format of each block is
checked.

The floor is the tile traffic of the same visits with every block written in
its best format and every fill reading only the blocks it needs, each in the
best format it was stored in (see the performance notes).
"""

import argparse
import collections
import re
import sys

LINE = 64
BEAT = 32
ANSWERS = {0: "reject", 1: "accept", 2: "fine"}
EPISODE_GAP = 256
BLOCK_BYTES = {"Q": 64, "H": 128, "R": 256, "C": 0}
FORMAT_NAMES = {"Q": "quarter", "H": "half", "R": "raw", "C": "cleared"}
# Streams by AXI ID and the surfaces each may touch
STREAM_REGIONS = {0: ("depth", "stencil"), 1: ("meta",), 2: ("meta",), 3: ("other",)}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace")
    parser.add_argument("--log", required=True, help="simulation log with the METRIC lines")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--height", type=int, required=True)
    parser.add_argument("--samples", type=int, default=4, help="MSAA samples per pixel")
    parser.add_argument("--depth-base", type=lambda v: int(v, 0), default=0x01_0000_0000)
    parser.add_argument("--stencil-base", type=lambda v: int(v, 0), default=0x02_0000_0000)
    parser.add_argument("--meta-base", type=lambda v: int(v, 0), default=0x03_0000_0000)
    return parser.parse_args()


def read_metric(log, name):
    with open(log, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^METRIC\s+(\S+)\s+(\S+)", line)
            if match and match.group(1) == name:
                return float(match.group(2))
    sys.exit(f"perf_traffic: {log} has no METRIC {name}")


def read_blocks(log):
    """Block states of the final metadata as the test prints them: CLEARED, QUARTER, HALF, RAW."""
    with open(log, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^\S+: blocks CLEARED (\d+) QUARTER (\d+) HALF (\d+) RAW (\d+)$",
                             line)
            if match:
                return tuple(int(v) for v in match.groups())
    sys.exit(f"perf_traffic: {log} has no line with the metadata block states")


def main():
    args = parse_args()
    samples = read_metric(args.log, "fine_tested_samples")
    if samples <= 0:
        sys.exit("perf_traffic: no fine-tested sample")
    tiles_x = (args.width + 7) // 8
    tiles_y = (args.height + 7) // 8
    tiles = 2 * tiles_x * tiles_y
    m = args.samples
    depth_end = args.depth_base + tiles * m * 256
    stencil_end = args.stencil_base + tiles * m * 64
    meta_line_end = args.meta_base + (tiles * 8 + LINE - 1) // LINE * LINE

    # EVENTS OF THE FRAME
    events = []
    beats_in = []
    answers_in = []
    marks = set()
    states = {}  # tile -> block states of its metadata entry at the end of the frame
    inside = False
    with open(args.trace) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            try:
                if kind == "M":
                    marks.add(fields[2])
                    inside = fields[2] == "clear"
                    continue
                if not inside:
                    continue
                cycle = int(fields[1])
                if kind == "R":
                    events.append(("R", cycle, int(fields[2]), int(fields[3], 16), int(fields[4])))
                elif kind == "W":
                    length, unchanged, blank = int(fields[4]), int(fields[5]), int(fields[6])
                    if len(fields) != 7 or unchanged > length + 1 or blank > length + 1:
                        raise ValueError(kind)
                    events.append(("W", cycle, int(fields[2]), int(fields[3], 16), length,
                                   unchanged, blank))
                elif kind == "T":
                    beat = (cycle, int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5], 16))
                    beats_in.append(beat)
                elif kind == "A":
                    if len(fields) != 6 or int(fields[5]) not in ANSWERS:
                        raise ValueError(kind)
                    answers_in.append((int(fields[2]), int(fields[3]), int(fields[4]), int(fields[5])))
                elif kind == "B":
                    written, best, changed = fields[3], fields[4], fields[5]
                    if not (len(written) == len(best) == len(changed) == m):
                        raise ValueError(kind)
                    if any(c not in "QHRX-" for c in written + best) or any(
                            c not in "01-" for c in changed):
                        raise ValueError(kind)
                    events.append(("B", cycle, int(fields[2]), written, best, changed))
                elif kind == "S":
                    index, entry = int(fields[2]), fields[3]
                    if (len(fields) != 4 or len(entry) != m or index in states
                            or any(c not in FORMAT_NAMES for c in entry)):
                        raise ValueError(kind)
                    states[index] = entry
                else:
                    raise ValueError(kind)
            except (ValueError, IndexError):
                sys.exit(f"perf_traffic: {args.trace}:{number}: cannot parse '{line.strip()}'")
    if "clear" not in marks or "flushed" not in marks:
        sys.exit(f"perf_traffic: {args.trace} lacks the clear or flushed mark")
    if len(beats_in) != len(answers_in):
        sys.exit(f"perf_traffic: {len(beats_in)} tile beats but {len(answers_in)} answers")

    # Latest tile beat of each tile, with its answer, at each point in time
    for beat, answer in zip(beats_in, answers_in):
        if beat[1:4] != answer[0:3]:
            sys.exit(f"perf_traffic: answer {answer} does not match tile beat {beat}")
        cycle, layer, tile_x, tile_y, full_cover = beat
        index = (layer * tiles_y + tile_y) * tiles_x + tile_x
        events.append(("T", cycle, index, full_cover, answer[3]))
    order = {"B": 0, "W": 0, "T": 1, "R": 2}
    events.sort(key=lambda e: (e[1], order[e[0]]))

    # CLASSIFICATION
    bytes_by = collections.Counter()
    bursts_by = collections.Counter()
    beats_by = collections.Counter()
    last_write = {}  # depth line -> order number of its last write
    latest_beat = {}  # tile -> (full_cover, answer)
    tile_beats = collections.Counter()
    fills = set()  # (tile, beat number) pairs that read depth
    write_number = 0
    beat_number = collections.Counter()

    # Bursts to one tile less than EPISODE_GAP cycles apart form one fill or write-back
    episodes = {"R": {}, "W": {}}  # tile -> [last cycle, bursts, beats, unchanged beats]
    finished = {"R": [], "W": []}

    def region_of(addr):
        if args.depth_base <= addr < depth_end:
            return "depth"
        if args.stencil_base <= addr < stencil_end:
            return "stencil"
        if args.meta_base <= addr < meta_line_end:
            return "meta"
        return "other"

    # A burst lies in one surface that its stream may touch, or it cannot be classified
    def region_of_burst(kind, cycle, stream, addr, length):
        region = region_of(addr)
        last = region_of(addr + (length + 1) * BEAT - 1)
        if region != last or region not in STREAM_REGIONS.get(stream, ()):
            sys.exit(f"perf_traffic: cannot classify the {kind} burst of stream {stream} at "
                     f"{addr:#x}, {length + 1} beats, cycle {cycle} ({region} to {last})")
        return region

    def episode(kind, cycle, addr, beats, unchanged=0):
        index = (addr - args.depth_base) // (m * 256)
        open_episodes = episodes[kind]
        current = open_episodes.get(index)
        if current is not None and cycle - current[0] > EPISODE_GAP:
            finished[kind].append(current)
            current = None
        started = current is None
        if started:
            current = [cycle, 0, 0, 0]
            open_episodes[index] = current
        current[0] = cycle
        current[1] += 1
        current[2] += beats
        current[3] += unchanged
        return started

    # Tile beats since the tile's last fill or write-back, and those a fill follows
    since = collections.defaultdict(list)
    fill_beats = {}

    # FLOOR
    stored = {}  # (tile, block) -> best format of what memory holds, CLEARED if absent
    fill_number = collections.Counter()
    floor_counted = set()  # (tile, fill number, block) already charged
    floor = collections.Counter()
    best_blocks = collections.Counter()
    written_blocks = collections.Counter()
    written_bytes = collections.Counter()
    last_format = {}  # (tile, block) -> format of its last write-back
    back_lines = 0
    for event in events:
        kind = event[0]
        if kind == "B":
            _, cycle, index, written, best, changed = event
            back_lines += 1
            for block in range(m):
                if written[block] == "-":
                    continue
                if written[block] == "X":
                    sys.exit(f"perf_traffic: write-back of tile {index} at cycle {cycle} wrote "
                             f"block {block} in chunks that form no format")
                written_blocks[written[block]] += 1
                written_bytes[written[block]] += BLOCK_BYTES[written[block]]
                last_format[(index, block)] = written[block]
                size = BLOCK_BYTES[best[block]]
                floor["write"] += size
                if changed[block] == "1":
                    floor["write_changed"] += size
                floor["write_measured"] += BLOCK_BYTES[written[block]]
                best_blocks[f"{written[block]}_as_{best[block]}"] += 1
                stored[(index, block)] = best[block]
            continue
        if kind == "T":
            _, cycle, index, full_cover, answer = event
            latest_beat[index] = (full_cover, answer)
            since[index].append((full_cover, answer))
            beat_number[index] += 1
            tile_beats[ANSWERS[answer]] += 1
            continue
        if kind == "W":
            _, cycle, stream, addr, length, unchanged, blank = event
            size = (length + 1) * BEAT
            write_number += 1
            region = region_of_burst("write", cycle, stream, addr, length)
            if region == "depth":
                if episode("W", cycle, addr, length + 1, unchanged):
                    since.pop((addr - args.depth_base) // (m * 256), None)
                for offset in range(0, size, LINE):
                    last_write[(addr + offset) // LINE] = write_number
            bytes_by[f"write_{region}"] += size
            bursts_by[f"write_{region}"] += 1
            beats_by[f"write_{region}"] += length + 1
            bytes_by[f"write_{region}_unchanged"] += unchanged * BEAT
            bytes_by[f"write_{region}_unstrobed"] += blank * BEAT
            if unchanged == length + 1:
                bytes_by[f"write_{region}_unchanged_burst"] += size
            continue

        _, cycle, stream, addr, length = event
        size = (length + 1) * BEAT
        region = region_of_burst("read", cycle, stream, addr, length)
        bytes_by[f"read_{region}"] += size
        bursts_by[f"read_{region}"] += 1
        beats_by[f"read_{region}"] += length + 1
        if region != "depth":
            continue
        if stream == 0 and episode("R", cycle, addr, length + 1):
            index = (addr - args.depth_base) // (m * 256)
            fill_beats[index] = since.pop(index, [])
            fill_number[index] += 1

        # Each 64-byte line of a depth read: chunk k of block s of a tile
        for offset in range(0, size, LINE):
            line = (addr + offset) // LINE
            tile_offset = (addr + offset - args.depth_base) % (m * 256)
            index = (addr + offset - args.depth_base) // (m * 256)
            chunk = tile_offset // (m * LINE)
            block = (tile_offset // LINE) % m
            first_line = (args.depth_base + index * m * 256 + block * LINE) // LINE
            if first_line not in last_write:
                cause = "cleared_block"
            elif line not in last_write:
                cause = "unwritten_chunk"
            elif last_write[line] < last_write[first_line]:
                cause = "stale_chunk"
            else:
                cause = "stored_chunk"
            bytes_by[f"read_depth_{cause}"] += LINE
            full_cover, answer = latest_beat.get(index, (0, -1))
            if stream == 0:
                fills.add((index, beat_number[index]))
                bytes_by[f"read_depth_after_{ANSWERS.get(answer, 'none')}"] += LINE
                # Every beat that can have caused the fill overwrites the whole block
                beats = fill_beats.get(index, [])
                overwritten = bool(beats) and all(a == 1 and (f >> block) & 1 for f, a in beats)
                if overwritten:
                    bytes_by["read_depth_overwritten_block"] += LINE
                # The floor reads each needed block of a fill once, in its stored best format
                key = (index, fill_number[index], block)
                if not overwritten and key not in floor_counted:
                    floor_counted.add(key)
                    floor["read"] += BLOCK_BYTES[stored.get((index, block), "C")]

    for kind in ("R", "W"):
        finished[kind].extend(episodes[kind].values())
    write_backs = finished["W"]
    unchanged_backs = [e for e in write_backs if e[3] == e[2]]
    bytes_by["write_depth_unchanged_tile"] = sum(e[2] for e in unchanged_backs) * BEAT

    # REPORT
    for key in ("read_depth_cleared_block", "read_depth_unwritten_chunk", "read_depth_stale_chunk",
                "read_depth_overwritten_block", "read_stencil", "write_stencil",
                "write_depth_unchanged_tile", "write_depth_unstrobed"):
        bytes_by.setdefault(key, 0)
    total = sum(bytes_by[k] for k in ("read_depth", "read_stencil", "read_meta", "read_other",
                                      "write_depth", "write_stencil", "write_meta", "write_other"))
    print(f"perf_traffic: {total} bytes traced, {int(samples)} fine-tested samples")
    for key in sorted(bytes_by):
        print(f"METRIC traffic_{key} {bytes_by[key] / samples:.4f}")
    for key in sorted(bursts_by):
        print(f"METRIC bursts_{key} {bursts_by[key]}")
        print(f"METRIC beats_per_burst_{key} {beats_by[key] / bursts_by[key]:.2f}")
    for kind, name in (("R", "fills"), ("W", "write_backs")):
        group = finished[kind]
        print(f"METRIC tile_{name} {len(group)}")
        if group:
            print(f"METRIC bursts_per_{name[:-1]} {sum(e[1] for e in group) / len(group):.2f}")
            print(f"METRIC bytes_per_{name[:-1]} {sum(e[2] for e in group) * BEAT / len(group):.1f}")
    print(f"METRIC tile_write_backs_unchanged {len(unchanged_backs)}")
    beats_total = sum(tile_beats.values())
    for answer in ("reject", "accept", "fine"):
        print(f"METRIC tile_beats_{answer} {tile_beats[answer]}")
    print(f"METRIC tile_beats_with_depth_read_share {len(fills) / max(1, beats_total):.4f}")
    print(f"METRIC tiles_of_surface {tiles}")

    # FLOOR
    if back_lines == 0 and bytes_by["write_depth"] != 0:
        sys.exit("perf_traffic: the trace has depth writes but no write-back (B) line")
    # Every depth write beat is a chunk beat of some B line or a beat with no strobes
    if floor["write_measured"] + bytes_by["write_depth_unstrobed"] != bytes_by["write_depth"]:
        sys.exit(f"perf_traffic: B lines account for {floor['write_measured']} depth write bytes "
                 f"and beats with no strobes for {bytes_by['write_depth_unstrobed']}, "
                 f"the W lines for {bytes_by['write_depth']}")
    others = sum(read_metric(args.log, f"bytes_per_sample_{stream}_{way}")
                 for stream in ("meta", "clear", "query") for way in ("read", "write"))
    measured = read_metric(args.log, "bytes_per_sample")
    for key in sorted(best_blocks):
        print(f"METRIC floor_blocks_written_{key} {best_blocks[key]}")
    print(f"METRIC floor_tile_read {floor['read'] / samples:.4f}")
    print(f"METRIC floor_tile_write {floor['write'] / samples:.4f}")
    print(f"METRIC floor_tile_write_changed_blocks {floor['write_changed'] / samples:.4f}")
    print(f"METRIC floor_other_streams {others:.4f}")
    print(f"METRIC floor_bytes_per_sample {(floor['read'] + floor['write']) / samples + others:.4f}")
    print(f"METRIC floor_bytes_per_sample_changed_blocks "
          f"{(floor['read'] + floor['write_changed']) / samples + others:.4f}")
    print(f"METRIC measured_bytes_per_sample {measured:.4f}")

    # SPLIT BY FORMAT
    # The last format traced for each block must be the state of its metadata entry
    if set(states) != set(range(tiles)):
        sys.exit(f"perf_traffic: {len(states)} metadata (S) lines for the {tiles} tiles")
    final = collections.Counter()
    mismatches = []
    for index in range(tiles):
        for block in range(m):
            traced = last_format.get((index, block), "C")
            final[states[index][block]] += 1
            if traced != states[index][block]:
                mismatches.append(f"tile {index} block {block} traced {traced}, "
                                  f"metadata {states[index][block]}")
    if mismatches:
        sys.exit(f"perf_traffic: {len(mismatches)} of {tiles * m} blocks were last written in "
                 f"another format than their metadata state holds, first "
                 f"{'; '.join(mismatches[:4])}")
    logged = read_blocks(args.log)
    if logged != tuple(final[c] for c in "CQHR"):
        sys.exit(f"perf_traffic: the log counts the metadata block states {logged}, "
                 f"the S lines {tuple(final[c] for c in 'CQHR')}")

    # The testbench splits the same writes from the memory model's burst log
    logged = {name: read_metric(args.log, f"bytes_per_sample_tile_write_{name}")
              for name in ("quarter", "half", "raw", "other", "unstrobed")}
    traced = {FORMAT_NAMES[c]: written_bytes[c] / samples for c in "QHR"}
    traced["other"] = 0.0
    traced["unstrobed"] = bytes_by["write_depth_unstrobed"] / samples
    for name, value in traced.items():
        # the log prints four decimals
        if abs(value - logged[name]) > 0.00006:
            sys.exit(f"perf_traffic: tile writes of {name} blocks are {value:.4f} bytes per "
                     f"sample in the trace and {logged[name]:.4f} in the log")
    for c in "QHR":
        print(f"METRIC tile_write_{FORMAT_NAMES[c]} {written_bytes[c] / samples:.4f}")
    print(f"METRIC tile_write_unstrobed {traced['unstrobed']:.4f}")
    for c in "QHR":
        print(f"METRIC tile_write_blocks_{FORMAT_NAMES[c]} {written_blocks[c]}")
    for c in "CQHR":
        print(f"METRIC metadata_blocks_{FORMAT_NAMES[c]} {final[c]}")
    print(f"METRIC metadata_blocks_matching_trace {tiles * m}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
