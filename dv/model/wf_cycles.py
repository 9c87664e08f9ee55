# Transaction-level cycle model

import bisect
import sys
from collections import deque
from dataclasses import dataclass, field

from wf_layer import OP_DWCONV, OP_FC, WGT_SLOT_WORDS, ceil_div

MAX_BEATS = 16
READ_BURSTS = 8
READ_BEATS = 64
WRITE_BURSTS = 8
WRITE_BEATS = 64
STATUS_BEATS = 4


@dataclass
class Latencies:
    """Memory settings and block latencies in cycles, as the verification guide lists them."""
    axi_latency: int = 40
    ready_rate: float = 0.8
    cmd_start: int = 2
    desc_fetch: int = 6
    desc_check: int = 11
    desc_ahead: int = 6
    desc_pair: int = 8
    check_after: int = 9
    job_leave: int = 1
    seq_free: int = 2
    store_issue: int = 3
    cmd_accept: int = 1
    walk_ahead: int = 1
    walk_steps: int = 8
    load_start: int = 13
    fc_load_start: int = 14
    ar_spacing: int = 3
    ar_next: int = 5
    ar_next_input: int = 15
    read_free: int = 3
    row_land: int = 6
    read_step: int = 9
    read_issue: float = 1.5
    read_window: int = 4
    wait_origin: int = 6
    drain: int = 5
    post_ack: int = 1
    held_start: int = 2
    release_read: int = 9
    release_address: int = 7
    wgt_land: int = 7
    wgt_address: int = 7
    chunk_leave: int = 3
    fence_release: int = 4
    row_queue: int = 3
    empty_fill: int = 16
    empty_release: int = 2
    post_slot: int = 5
    store_release: int = 7
    post_fill: int = 18
    row_done: int = 18
    store_lead: int = 2
    store_read: int = 5
    status_address: int = 11
    cascade_status: int = 9
    cascade_done: int = 0
    cascade_lead: float = 1.5
    entry_free: int = 4
    entry_free_cascade: int = 2


@dataclass
class LayerCycles:
    start: float = 0.0
    completion: float = 0.0
    stepping: int = 0
    dma_wait: float = 0.0
    post_wait: float = 0.0

    @property
    def total(self):
        return self.completion - self.start


def bursts(addr, words):
    """Split a run of 8-byte words into INCR bursts of up to 16 beats within 4 KiB."""
    result = []
    while words > 0:
        room = (4096 - (addr & 4095)) >> 3
        beats = min(words, MAX_BEATS, room)
        result.append((addr, beats))
        addr += 8 * beats
        words -= beats
    return result


class ReadChannel:
    def __init__(self, lat):
        self.lat = lat
        self.ar_last = -1e9
        self.r_next = 0.0
        self.gapless = False
        self.outstanding = deque()

    def burst(self, ready, beats, spacing):
        """Issue one burst no earlier than spacing cycles after the previous address."""
        lat = self.lat
        wait = 1.0 / lat.ready_rate - 1.0
        t = max(ready, self.ar_last + spacing)

        # Keep within 8 bursts and 64 buffered beats, freed beat by beat
        while self.outstanding and self.outstanding[0][1] <= t:
            self.outstanding.popleft()
        if len(self.outstanding) >= READ_BURSTS:
            t = max(t, self.outstanding.popleft()[1])
        excess = sum(b for _, _, b in self.outstanding) + beats - READ_BEATS
        for first_free, _, held in self.outstanding:
            if excess <= held:
                if excess > 0:
                    t = max(t, first_free + (excess - 1) / lat.ready_rate)
                break
            excess -= held

        # Issue the address, then stream the beats in order
        t_ar = t + wait
        self.ar_last = t_ar
        arrival = t_ar + lat.axi_latency + wait
        self.gapless = self.r_next > 0 and self.r_next >= arrival
        first = max(arrival, self.r_next)
        last = first + (beats - 1) / lat.ready_rate
        self.r_next = last + 1.0 / lat.ready_rate
        self.outstanding.append((first + lat.read_free, last + lat.read_free, beats))
        return last


class WriteChannel:
    def __init__(self, lat):
        self.lat = lat
        self.aw_free = 0.0
        self.w_next = 0.0
        self.read_next = 0.0
        self.buffered = deque()
        self.outstanding = deque()
        self.records = []

    def record(self, ready):
        """Queue a status record that may be addressed from cycle ready on."""
        bisect.insort(self.records, ready)

    def _address(self, ready, beats):
        """Address one burst from cycle ready and return its first and last W beat and its
        response."""
        lat = self.lat
        wait = 1.0 / lat.ready_rate - 1.0
        t = max(ready, self.aw_free)
        while self.outstanding and self.outstanding[0] <= t:
            self.outstanding.popleft()
        if len(self.outstanding) >= WRITE_BURSTS:
            t = max(t, self.outstanding.popleft())
        t_aw = t + wait
        self.aw_free = t_aw + 1.0
        first = max(t_aw + 1.0 + wait, self.w_next)
        last = first + (beats - 1) / lat.ready_rate
        self.w_next = last + 1.0 / lat.ready_rate

        # The memory answers a latency after the address, once every beat is in
        done = max(t_aw + lat.axi_latency, last + 1.0) + wait
        self.outstanding.append(done)
        return first, last, done

    def _records_before(self, t):
        """Address the status records that wait at a burst boundary before cycle t."""
        while self.records and self.records[0] <= max(t, self.aw_free):
            self._address(self.records.pop(0), STATUS_BEATS)

    def flush(self):
        while self.records:
            self._address(self.records.pop(0), STATUS_BEATS)

    def store(self, rows):
        """Issue the bursts of one store, given (ready, runs) per row, and return its last
        scratchpad read request and its last response.

        The store sequencer waits at each row's first burst and requests the row
        store_lead cycles after the row is ready and the sequencer has arrived.
        """
        lat = self.lat
        read = self.read_next
        last_read = response = max((ready for ready, _ in rows), default=self.read_next)
        for ready, runs in rows:
            read = max(read + lat.store_lead, ready + lat.store_lead)
            for addr, words in runs:
                for _, beats in bursts(addr, words):

                    # Read the burst from the scratchpad into the 64-beat buffer
                    while self.buffered and sum(b for _, b in self.buffered) + beats > WRITE_BEATS:
                        read = max(read, self.buffered.popleft()[0])
                    read += beats
                    last_read = read - 1

                    # Address only a fully buffered burst, behind any waiting status record
                    buffered = last_read + lat.store_read
                    self._records_before(buffered)
                    _, last, done = self._address(buffered, beats)
                    self.buffered.append((last, beats))
                    response = max(response, done)
        self.read_next = read
        return last_read, response


@dataclass(eq=False)
class ReadItem:
    layer: int
    kind: str
    runs: list
    gate_release: list = field(default_factory=list)
    fence: tuple = None
    done: float = None
    run_done: list = None


@dataclass(eq=False)
class Unit:
    index: int
    layer: int
    duration: int
    pixels: int
    pass_end: bool
    last: int = 0
    reads: list = field(default_factory=list)
    release: list = field(default_factory=list)
    cascade_from: int = -1
    rows_from: ReadItem = None
    row_needs: list = field(default_factory=list)
    planes: int = 1
    ready_last: float = 0.0
    lengths: list = field(default_factory=list)
    first_step: int = 0
    windows: int = 1
    body_end: float = None
    end: float = None


@dataclass(eq=False)
class StoreItem:
    layer: int
    rows: list
    byte_lo: int
    byte_hi: int
    fill_unit: int
    empty: bool = False
    last_read: float = None
    response: float = None


def row_runs(layer, y):
    """Return the contiguous word runs of stored row y."""
    wpp = layer.out_wpp
    row = layer.out_addr + 8 * y * layer.out_pitch
    if layer.out_pix == wpp:
        return [(row, layer.st_w * wpp)]
    return [(row + 8 * x * layer.out_pix, wpp) for x in range(layer.st_w)]


def tile_rows(layer, y_lo, y_hi, pair_end):
    """Return (stored row, unit that completes it) for a row tile, None for the full slot.

    A completed row pair gives two stored rows, or one pooled row, and the
    tile's last stored row waits for the full slot.
    """
    rows = []
    for y in range(y_lo, y_hi, 2):
        if layer.pool:
            if y + 1 < y_hi and (y >> 1) < layer.st_h:
                rows.append((y >> 1, pair_end[y]))
        else:
            rows.extend((r, pair_end[y]) for r in range(y, min(y + 2, y_hi)))
    if rows:
        rows[-1] = (rows[-1][0], None)
    return rows


def pass_row_needs(layer, record, lengths, first_row):
    """Return (step offset, slot row) where a pass first needs a later input row."""
    needs = []
    offset = 0
    highest = -1
    per_ky = layer.kw * layer.cpk
    for step, length in enumerate(lengths):
        chunk, row = divmod(step, record.rows)
        ky = chunk // per_ky
        in_row = (record.y + row) * layer.stride + ky - layer.padt
        if 0 <= in_row < layer.in_h and in_row - first_row > highest:
            highest = in_row - first_row
            needs.append((offset, highest))
        offset += int(length)
    return needs


def input_rows(layer, y_lo, y_hi):
    s = layer.stride
    lo = max(0, y_lo * s - layer.padt)
    hi = min(layer.in_h, (y_hi - 1) * s - layer.padt + layer.kh)
    return lo, hi


class JobModel:
    """Predict per-layer cycles of the jobs of one case, all pushed at once."""

    def __init__(self, jobs, lat=None, failing=None):
        """failing is (job index, layer index) of a descriptor that is fetched after the
        modelled layers and fails its check, or None."""
        self.lat = lat or Latencies()
        self.layers = []
        self.job_of = []
        self.first_in_job = []
        self.desc_addr = []
        for job_index, job in enumerate(jobs):
            for index, (layer, schedule) in enumerate(zip(job["layers"], job["schedules"])):
                self.layers.append((layer, schedule))
                self.job_of.append(job_index)
                self.first_in_job.append(index == 0)
                self.desc_addr.append(job["desc_addr"] + 64 * index)

        # Fetch a failing descriptor ahead like any other
        if failing is not None:
            job_index, index = failing
            self.job_of.append(job_index)
            self.first_in_job.append(index == 0)
            self.desc_addr.append(jobs[job_index]["desc_addr"] + 64 * index)
        self.push_time = [job.get("push_time", 0) for job in jobs]
        self.rd = ReadChannel(self.lat)
        self.wr = WriteChannel(self.lat)
        self.result = [LayerCycles() for _ in self.layers]
        self._build()

    # Program order of reads, compute units and stores

    def _build(self):
        count = len(self.layers)
        self.units = []
        self.stores = []
        self.layer_units = []
        self.layer_stores = [[] for _ in range(count)]
        self.fill_time = {}
        self.row_time = {}
        self.slot_release = {}
        self.ring_release = [None, None]
        self.ring_index = 0
        self.step_count = 0
        self.step_chunk = []
        self.step_windows = []
        self.commands = []
        desc = [ReadItem(m, "desc", [(self.desc_addr[m], 4)]) for m in range(len(self.desc_addr))]
        bodies = []
        for m, (layer, schedule) in enumerate(self.layers):
            body = []
            first_unit = len(self.units)
            if layer.op == OP_FC:
                self._build_fc(m, layer, schedule, body)
            else:
                self._build_conv(m, layer, schedule, body)
            self.layer_units.append((first_unit, len(self.units)))
            bodies.append(body)

        self.unit_first_step = [unit.first_step for unit in self.units]
        self.layer_commands = [[] for _ in range(count)]
        for k, command in enumerate(self.commands):
            self.layer_commands[command[0]].append(k)

        # Read each descriptor ahead of the loads of the layer whose hand-over requests it
        ahead = [[] for _ in range(count)]
        for k in range(1, len(desc)):
            trigger = k - 1
            if (not self.first_in_job[k] and self._casout(k - 1) and self._same_job(k - 2, k)
                    and self._casout(k - 2)):
                trigger = k - 2
            ahead[trigger].append(desc[k])
        self.reads = [desc[0]]
        for m in range(count):
            self.reads.extend(ahead[m])
            self.reads.extend(bodies[m])
        self.desc_item = desc

    def _slot_gate(self, slot):
        previous = self.slot_release.get(slot)
        return [previous] if previous is not None else []

    def _weight_load(self, m, addr, words, body):
        item = ReadItem(m, "wgt", [(addr, words)])
        slot = self.ring_index & 1
        if self.ring_release[slot] is not None:
            item.gate_release = [self.ring_release[slot]]
        self.ring_index += 1
        body.append(item)
        return item, slot

    def _new_unit(self, m, duration, pixels, pass_end, last):
        layer = self.layers[m][0]
        unit = Unit(len(self.units), m, duration, pixels, pass_end, last)
        unit.first_step = self.step_count
        if layer.op == OP_DWCONV:
            unit.planes = 2 if layer.act16 else 1
        else:
            unit.planes = min(layer.wpc, layer.in_wpp)
        self.units.append(unit)
        return unit

    def _add_chunks(self, unit, rows, first_chunk):
        """Note the first step and the weight windows of the chunk of every step of a unit."""
        layer = self.layers[unit.layer][0]
        if layer.op == OP_DWCONV:
            words = 2 if layer.wgt16 else 1
        else:
            words = 32 if layer.wgt16 else 16
        for k in range(len(unit.lengths)):
            chunk = k // rows
            self.step_chunk.append(unit.first_step + chunk * rows)
            params = 8 if first_chunk and chunk == 0 else 0
            self.step_windows.append(ceil_div(words + params, 4))
        unit.windows = self.step_windows[unit.first_step]
        self.step_count += len(unit.lengths)

    def _build_conv(self, m, layer, schedule, body):
        weight_tiles = layer.weight_tiles
        row_tiles = layer.row_tiles
        passes_by_tile = {}
        for index, record in enumerate(schedule.passes):
            passes_by_tile.setdefault((record.row_tile, record.weight_tile), []).append(index)
        gw = layer.group_words
        single = len(weight_tiles) == 1
        shared = None

        for i, (y_lo, y_hi) in enumerate(row_tiles):

            # Reuse a single weight tile across row tiles
            loads = [None] * len(weight_tiles)
            if single and shared is not None:
                loads[0] = shared

            # Read the first weight tile ahead of the first input rows
            if i == 0:
                g_lo, g_hi = weight_tiles[0]
                loads[0] = self._weight_load(m, layer.w_addr + 8 * g_lo * gw,
                                             (g_hi - g_lo) * gw, body)
                shared = loads[0]

            # Load the input rows of the row tile
            in_item = None
            if not layer.casin:
                in_slot = layer.in_slot(i)
                lo, hi = input_rows(layer, y_lo, y_hi)
                runs = [(layer.in_addr + 8 * y * layer.in_pitch, layer.in_w * layer.in_wpp)
                        for y in range(lo, hi)]
                in_item = ReadItem(m, "act", runs, gate_release=self._slot_gate(in_slot))
                if runs:
                    in_item.fence = (runs[0][0], runs[-1][0] + 8 * runs[-1][1])
                body.append(in_item)
            else:
                in_slot = layer.in_a

            # Run the passes of every weight tile
            last_unit = None
            pair_end = {}
            streaming = in_item is not None and bool(in_item.runs)
            for j, (g_lo, g_hi) in enumerate(weight_tiles):
                if loads[j] is None:
                    loads[j] = self._weight_load(m, layer.w_addr + 8 * g_lo * gw,
                                                 (g_hi - g_lo) * gw, body)
                    shared = loads[j]
                w_item, w_slot = loads[j]
                passes_first = len(self.units)
                for n, p in enumerate(passes_by_tile[(i, j)]):
                    record = schedule.passes[p]
                    lengths = schedule.lengths[record.first_step:
                                               record.first_step + record.steps]
                    unit = self._new_unit(m, int(lengths.sum()), record.pixels, True,
                                          int(lengths[-1]))
                    unit.lengths = [int(x) for x in lengths]
                    self._add_chunks(unit, record.rows, True)
                    pair_end[record.y] = unit.index
                    if streaming:
                        unit.rows_from = in_item
                        unit.row_needs = pass_row_needs(layer, record, lengths, lo)
                    if n == 0:
                        unit.reads = [w_item]
                        if in_item and not streaming:
                            unit.reads.append(in_item)
                        if layer.casin:
                            unit.cascade_from = m - 1
                        if j == 0:
                            unit.release = self._slot_gate(layer.out_slot(i))
                    last_unit = unit
                self.commands.append((m, passes_first, last_unit.index,
                                      j == len(weight_tiles) - 1))

                # Release the weight slot with the last window of the tile's last chunk
                if not single or i == len(row_tiles) - 1:
                    self.ring_release[w_slot] = ("chunk", last_unit.index)

            # The slot is released by its last step, which waits for the whole load
            if streaming:
                last_unit.reads.append(in_item)

            self.slot_release[in_slot] = ("unit", last_unit.index)

            # Store the row tile, or keep it for the next layer
            out_slot = layer.out_slot(i)
            if layer.casout:
                self.slot_release[out_slot] = None
                continue
            rows = [(row_runs(layer, y), unit) for y, unit in
                    tile_rows(layer, y_lo, y_hi, pair_end)]
            if layer.pool:
                s_lo, s_hi = y_lo >> 1, min(y_hi >> 1, layer.st_h)
            else:
                s_lo, s_hi = y_lo, y_hi
            store = StoreItem(m, rows,
                              layer.out_addr + 8 * s_lo * layer.out_pitch,
                              layer.out_addr + 8 * s_hi * layer.out_pitch, last_unit.index)
            self.stores.append(store)
            self.layer_stores[m].append(store)
            self.slot_release[out_slot] = ("store", store)

    def _build_fc(self, m, layer, schedule, body):
        total_words = layer.ngroups * layer.group_words
        segments = ceil_div(total_words, WGT_SLOT_WORDS)

        # Load the input vector
        in_item = ReadItem(m, "fcin", [(layer.in_addr, layer.in_wpp)],
                           gate_release=self._slot_gate(layer.in_a))
        in_item.fence = (layer.in_addr, layer.in_addr + 8 * layer.in_wpp)
        body.append(in_item)

        # Find the words each step needs
        chunk_words = 32 if layer.wgt16 else 16
        need_lo = []
        for record in schedule.passes:
            base = record.group * layer.group_words
            need_lo.extend(base if chunk == 0 else base + 8 + chunk * chunk_words
                           for chunk in range(record.steps))
        first_unit = len(self.units)
        seg_last_step = [0] * segments
        for step, hi in enumerate(schedule.wgt_hi):
            for seg in range(need_lo[step] // WGT_SLOT_WORDS, (int(hi) - 1) // WGT_SLOT_WORDS + 1):
                seg_last_step[seg] = step

        # Stream the weight segments through the ring
        seg_items = []
        for seg in range(segments):
            words = min(WGT_SLOT_WORDS, total_words - seg * WGT_SLOT_WORDS)
            item, slot = self._weight_load(m, layer.w_addr + 8 * seg * WGT_SLOT_WORDS, words,
                                           body)
            seg_items.append(item)
            self.ring_release[slot] = ("chunk", first_unit + seg_last_step[seg])

        # Run one unit per step
        step = 0
        for record in schedule.passes:
            for chunk in range(record.steps):
                length = int(schedule.lengths[step])
                unit = self._new_unit(m, length, 1, chunk == record.steps - 1, length)
                unit.lengths = [length]
                self._add_chunks(unit, 1, chunk == 0)
                unit.reads = [seg_items[(int(schedule.wgt_hi[step]) - 1) // WGT_SLOT_WORDS]]
                if step == 0:
                    unit.reads.append(in_item)
                    unit.release = self._slot_gate(layer.out_a)
                step += 1
        last_unit = self.units[-1]
        self.commands.append((m, first_unit, last_unit.index, True))
        self.slot_release[layer.in_a] = ("unit", last_unit.index)

        # Keep the vector in its slot for the next layer, or store it
        if layer.casout:
            self.slot_release[layer.out_a] = None
            return
        store = StoreItem(m, [([(layer.out_addr, layer.out_wpp)], None)], layer.out_addr,
                          layer.out_addr + 8 * layer.out_wpp, last_unit.index)
        self.stores.append(store)
        self.layer_stores[m].append(store)
        self.slot_release[layer.out_a] = ("store", store)

    # Evaluation in program order, each engine advanced on demand

    def run(self):
        self.read_cursor = 0
        self.unit_cursor = 0
        self.store_cursor = 0
        self.post_free = 0.0
        self.acks = []
        self.post_gate = []
        self.slot_wait = (0.0, 0.0)
        self.prev_end = 0.0
        self.layer_start = {}
        self.taken_time = {}
        self.accept_time = {}
        self.step_start = []
        self.step_read = []
        self.completion = {}
        sys.setrecursionlimit(max(sys.getrecursionlimit(), 20000))
        self._advance_units(len(self.units) - 1)
        for m in range(len(self.layers)):
            self._completion(m)
        for m, res in enumerate(self.result):
            res.start = self._start(m)
            res.completion = self.completion[m]
            res.stepping = int(self.layers[m][1].stepping)
        return self.result

    def _event(self, event):
        """Return the first read address of a load that waits for a slot release."""
        kind, target = event
        lat = self.lat
        if kind == "unit":
            return self._release(self.units[target]) + lat.release_address
        if kind == "chunk":
            unit = self.units[target]
            last = unit.first_step + len(unit.lengths) - 1
            return self._last_window(self.step_chunk[last], 2) + lat.wgt_address
        self._advance_store(target)
        if target.empty:
            return target.response + 1
        return target.last_read + lat.store_release + lat.release_address - lat.post_slot

    def _slot_free(self, event):
        """Return the first pixel cycle of a pass that waits for a slot release."""
        kind, target = event
        lat = self.lat
        if kind == "unit":
            return self._release(self.units[target]) + lat.post_slot
        self._advance_store(target)
        if target.empty:
            return target.response + 1
        return target.last_read + lat.store_release

    def _read_request(self, j):
        """Return the last activation read request of global step j."""
        if j >= len(self.step_read):
            self._advance_units(bisect.bisect_right(self.unit_first_step, j) - 1)
        return self.step_read[j]

    def _last_window(self, first, depth):
        """Return the last weight window request of the chunk whose first step is first.

        Chunk c is read after the last window of chunk c - 1 and after chunk
        c - 2 leaves the weight buffer with its last step.
        """
        lat = self.lat
        unit = self.units[bisect.bisect_right(self.unit_first_step, first) - 1]
        layer_first = self.units[self.layer_units[unit.layer][0]].first_step
        windows = self.step_windows[first]
        if depth == 0 or first == layer_first:
            return self._read_request(first)
        previous = self.step_chunk[first - 1]
        after = self._last_window(previous, depth - 1)
        if previous > layer_first:
            after = max(after, self._leave(previous - 1, depth - 1))
        return after + lat.read_issue + 2 * (windows - 1)

    def _leave(self, j, depth):
        """Return the cycle in which global step j leaves the operand buffer."""
        later = max(self._read_request(j), self._last_window(self.step_chunk[j], depth))
        return later + self.lat.chunk_leave

    def _release(self, unit):
        """Return the last operand read request of the releasing step, which waits for the
        whole load and comes at least release_read cycles before the step."""
        lat = self.lat
        self._advance_units(unit.index)
        last_start = unit.end - unit.last
        last = unit.first_step + len(unit.lengths) - 1
        request = max(self.step_read[last], unit.ready_last - lat.read_step)
        return min(request, last_start - lat.release_read)

    def _start(self, m):
        if m not in self.layer_start:
            if self.first_in_job[m]:

                # A queued job leaves the queue once the last layer ahead of it is taken
                t = float(self.push_time[self.job_of[m]] + self.lat.cmd_start)
                if m >= 1:
                    t = max(t, self._taken(m - 1) + self.lat.job_leave)
            else:
                t = self._completion(m - 1)
            self.layer_start[m] = t
        return self.layer_start[m]

    def _casout(self, m):
        return 0 <= m < len(self.layers) and self.layers[m][0].casout

    def _same_job(self, a, b):
        return a >= 0 and self.job_of[a] == self.job_of[b]

    def _request(self, k):
        """Return ARVALID of the descriptor read of layer k."""
        lat = self.lat
        if self.first_in_job[k]:
            return self._start(k) + lat.desc_fetch

        # A CASOUT layer reads the next descriptor for its own check
        if not self._casout(k - 1):
            return self._taken(k - 1) + lat.desc_ahead
        if self._same_job(k - 2, k) and self._casout(k - 2):
            return self._taken(k - 2) + lat.desc_ahead
        return self._check(k - 1) + lat.desc_pair

    def _check(self, m):
        self._advance_reads(self.desc_item[m])
        return self.desc_item[m].done

    def _taken(self, m):
        """Return the cycle in which the sequencer takes layer m."""
        if m in self.taken_time:
            return self.taken_time[m]
        lat = self.lat
        checked = m + 1 if self._casout(m) and m + 1 < len(self.desc_item) else m
        t = self._check(checked) + lat.desc_check

        # Check only after the layer ahead is taken, and wait for the sequencer
        if m >= 1:
            t = max(t, self._taken(m - 1) + lat.check_after)
            t = max(t, self._seq_done(m - 1) + lat.seq_free)

        # Wait for the layer entry that layer m - 2 frees when it completes
        if m >= 2:
            free = lat.entry_free_cascade if self._casout(m - 2) else lat.entry_free
            t = max(t, self._completion(m - 2) + free)
        self.taken_time[m] = t
        return t

    def _step(self, j):
        """Return the start of global step j."""
        unit = bisect.bisect_right(self.unit_first_step, j) - 1
        self._advance_units(unit)
        return self.step_start[j]

    def _generated(self, k):
        """Return the cycle in which the operand fetch generates the last step of command k."""
        lat = self.lat
        unit = self.units[self.commands[k][2]]
        j = unit.first_step + len(unit.lengths) - 1
        t = self._accept(k)
        if j >= lat.walk_steps:
            t = max(t, self._step(j - lat.walk_steps) + lat.walk_ahead)
        return t

    def _accept(self, k):
        """Return the cycle in which the operand fetch accepts compute command k.

        Its queue holds the command being walked and one more, so command k
        waits until the last step of command k - 2 is generated.
        """
        if k in self.accept_time:
            return self.accept_time[k]
        lat = self.lat
        m = self.commands[k][0]
        if k == 0 or self.commands[k - 1][0] != m:
            t = self._taken(m)
        else:
            t = self._accept(k - 1)
            if self.commands[k - 1][3] and not self.layers[m][0].casout:
                t += lat.store_issue
        if k >= 2:
            t = max(t, self._generated(k - 2) + lat.cmd_accept)
        self.accept_time[k] = t
        return t

    def _seq_done(self, m):
        """Return the cycle in which the sequencer has issued the last command of layer m."""
        lat = self.lat
        k = self.layer_commands[m][-1]
        t = self._accept(k)
        if not self.layers[m][0].casout:
            t += lat.store_issue
        return t

    def _issue(self, m):
        """Return ARVALID of the first load of layer m."""
        lat = self.lat
        setup = lat.fc_load_start if self.layers[m][0].op == OP_FC else lat.load_start
        return self._taken(m) + setup

    def _completion(self, m):
        if m not in self.completion:
            first, end = self.layer_units[m]
            self._advance_units(end - 1)
            if self.layers[m][0].casout:
                done = self.fill_time[end - 1] + self.lat.cascade_done
            else:
                done = 0.0
                for store in self.layer_stores[m]:
                    self._advance_store(store)
                    done = max(done, store.response)
            self.completion[m] = done
        return self.completion[m]

    def _advance_reads(self, target):
        lat = self.lat
        while target.done is None:
            item = self.reads[self.read_cursor]
            if item.kind == "desc":
                t = self._request(item.layer)
            else:
                t = self._issue(item.layer)
            for event in item.gate_release:
                if event is not None:
                    t = max(t, self._event(event))
            if item.fence:
                lo, hi = item.fence
                for store in self.stores:
                    if store.layer >= item.layer:
                        break
                    if store.byte_lo < hi and lo < store.byte_hi:
                        self._advance_store(store)
                        t = max(t, store.response + lat.fence_release)
            done = t
            item.run_done = []
            spacing = lat.ar_next_input if item.kind == "act" else lat.ar_next
            for addr, words in item.runs:
                gapless = None
                for _, beats in bursts(addr, words):
                    done = max(done, self.rd.burst(t, beats, spacing))
                    spacing = lat.ar_spacing
                    if gapless is None:
                        gapless = self.rd.gapless

                # Queue a row whose beats follow the previous ones without a gap
                if item.kind == "act" and gapless and lat.ready_rate >= 1.0:
                    done += lat.row_queue
                item.run_done.append(done)
            item.done = done
            self.read_cursor += 1

    def _advance_units(self, target):
        lat = self.lat
        while self.unit_cursor <= target:
            unit = self.units[self.unit_cursor]
            m = unit.layer
            first_of_layer = unit.index == self.layer_units[m][0]

            # Wait for operands and cascaded input
            reads = 2 * (unit.planes - 1) + lat.read_step
            lead = lat.row_land + reads
            data_ready = 0.0
            for item in unit.reads:
                self._advance_reads(item)
                if item.kind == "wgt":
                    windows = 2 * (unit.windows - 1)
                    data_ready = max(data_ready,
                                     item.done + lat.wgt_land + windows + lat.read_step)
                else:
                    data_ready = max(data_ready, item.done + lead)
            if unit.cascade_from >= 0:
                _, producer_end = self.layer_units[unit.cascade_from]
                data_ready = max(data_ready,
                                 self.fill_time[producer_end - 1] + lat.cascade_lead + reads)
            if first_of_layer:
                data_ready = max(data_ready, self._issue(m) + lead)
            self.post_gate.extend(event for event in unit.release if event is not None)
            free = self.prev_end
            begin = max(free, data_ready)
            counted_from = free
            if first_of_layer:
                origin = self._issue(m) + lat.wait_origin
                counted_from = max(free, origin)
            self.result[m].dma_wait += max(0.0, begin - counted_from)

            # Wait step by step for the input rows as they land
            cursor = begin
            position = 0
            unit.ready_last = data_ready
            held = {}
            if unit.rows_from is not None:
                self._advance_reads(unit.rows_from)
                landed = unit.rows_from.run_done
                for offset, row in unit.row_needs:
                    cursor += offset - position
                    position = offset
                    ready = landed[row] + lead
                    unit.ready_last = max(unit.ready_last, ready)
                    if ready > cursor:
                        self.result[m].dma_wait += ready - cursor
                        held[offset] = ready - cursor
                        cursor = ready

            # Hold the last step of a pass until every earlier pass is acknowledged
            body_end = cursor + unit.duration - unit.last - position
            last_begin = body_end
            if unit.pass_end and self.acks:
                last_begin = max(body_end, self.acks[-1] + lat.held_start)

            # Count the part of the hold in which the post-processor waited for its slot
            slot_lo, slot_hi = self.slot_wait
            slot_part = max(0.0, min(last_begin, slot_hi) - max(body_end, slot_lo))
            self.result[m].dma_wait += slot_part
            self.result[m].post_wait += last_begin - body_end - slot_part
            unit.body_end = body_end
            unit.end = last_begin + unit.last
            self.prev_end = unit.end

            # Note the start of every step for the operand fetch walk
            t = begin
            offset = 0
            waited = {unit.first_step} if data_ready > free else set()
            for k, length in enumerate(unit.lengths[:-1]):
                if offset in held:
                    waited.add(unit.first_step + k)
                t += held.get(offset, 0.0)
                self.step_start.append(t)
                t += length
                offset += length
            if offset in held:
                waited.add(unit.first_step + len(unit.lengths) - 1)
            self.step_start.append(last_begin)
            self._note_reads(unit, waited)

            # Post-process the finished pass
            if unit.pass_end:
                drain_valid = unit.end - 1 + lat.drain
                cycles = max(1, unit.pixels)
                post_begin = max(drain_valid, self.post_free)

                # Skip the cycle right after an acknowledge
                if self.acks and abs(post_begin - self.acks[-1] - 1) < 0.5:
                    post_begin = self.acks[-1] + 2

                # Write the output slot only once its earlier user has released it
                slot_free = post_begin
                for event in self.post_gate:
                    slot_free = max(slot_free, self._slot_free(event) + lat.post_slot)
                self.post_gate = []
                self.slot_wait = (post_begin, slot_free)
                ack = slot_free + cycles - 1 + lat.post_ack
                self.post_free = slot_free + cycles
                self.acks.append(ack)
                if unit.pixels:
                    self.fill_time[unit.index] = ack + lat.post_fill
                    self.row_time[unit.index] = ack + lat.row_done
                else:
                    self.fill_time[unit.index] = ack + lat.empty_fill
                    self.row_time[unit.index] = ack + lat.empty_fill

                # Queue the status record of a CASOUT layer once its slot is full
                if self.layers[m][0].casout and unit.index == self.layer_units[m][1] - 1:
                    self.wr.record(self.fill_time[unit.index] + lat.cascade_status)
            self.unit_cursor += 1
            self._issue_stores()

    def _note_reads(self, unit, waited):
        """Note the last activation read request of every step of a unit.

        The reads of step i start once step i - 4 has started, the reads of
        step i - 1 are done and step i - 2 has left the operand buffer, and a
        step that waited for its operands was read read_step before it started.
        """
        lat = self.lat
        spread = 2 * (unit.planes - 1)
        layer_first = self.units[self.layer_units[unit.layer][0]].first_step
        for j in range(unit.first_step, unit.first_step + len(unit.lengths)):
            latest = self.step_start[j] - lat.read_step
            request = None
            if j not in waited:
                if j >= lat.read_window:
                    request = self.step_start[j - lat.read_window] + lat.read_issue + spread
                if j >= 1:
                    chained = self.step_read[j - 1] + 2 + spread
                    request = chained if request is None else max(request, chained)
                if j - 2 >= layer_first:
                    emptied = self._leave(j - 2, 2) + lat.read_issue + spread
                    request = emptied if request is None else max(request, emptied)
            self.step_read.append(latest if request is None else min(request, latest))

    def _issue_stores(self):
        while self.store_cursor < len(self.stores):
            store = self.stores[self.store_cursor]
            if store.fill_unit >= self.unit_cursor:
                return
            lat = self.lat
            fill = self.fill_time[store.fill_unit]
            rows = [(fill if unit is None else min(self.row_time[unit], fill), runs)
                    for runs, unit in store.rows]

            # Release the slot of a store without words after the stores ahead of it respond
            if not any(words for _, runs in rows for _, words in runs):
                release = fill
                for earlier in self.stores[:self.store_cursor]:
                    release = max(release, earlier.response)
                store.empty = True
                store.response = release + lat.empty_release
                store.last_read = store.response
            else:
                store.last_read, store.response = self.wr.store(rows)
            self.store_cursor += 1

            # Queue the status record once the layer's last store has its response
            if store is self.layer_stores[store.layer][-1]:
                self.wr.record(store.response + lat.status_address)

    def _advance_store(self, store):
        if store.response is None:
            self._advance_units(store.fill_unit)
            self._issue_stores()
