# Memory image, expected results and case files

import json
import os

import numpy as np

from wf_cycles import JobModel, Latencies
from wf_layer import CODE_OK, OP_FC, check_layer, pack_pixels, run_layer, unpack_pixels
from wf_schedule import build_schedule
from wf_terms import term_counts

LANES = 1024
REG_ID = 0x000
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_JOB_ADDR = 0x018
REG_JOB_PUSH = 0x01C
REG_ERR_INFO = 0x020
REG_JOBS_DONE = 0x024
CTRL_RUN = 0x101
IRQ_ALL = 0xF


def read_map(memory, addr, pitch, height, width, channels, wide):
    """Read a [height, width, channels] map from a word dictionary."""
    wpp = -(-channels // (4 if wide else 8))
    words = np.zeros((height, width, wpp), dtype=np.uint64)
    for y in range(height):
        for x in range(width):
            base = (addr >> 3) + y * pitch + x * wpp
            for w in range(wpp):
                words[y, x, w] = memory.get(base + w, 0)
    return unpack_pixels(words, channels, wide)


def map_words(addr, row_pitch, pixel_pitch, values, wide):
    """Return (word address, data) for every word of a map, row by row."""
    packed = pack_pixels(values, wide)
    result = []
    height, width, wpp = packed.shape
    for y in range(height):
        for x in range(width):
            base = (addr >> 3) + y * row_pitch + x * pixel_pitch
            result.extend((base + w, int(packed[y, x, w])) for w in range(wpp))
    return result


def speedups(layer, inputs, schedule):
    """Return the speedup estimate, the speedup over a bit-serial array and lane utilization.

    The bit-serial array is charged P_act x P_wgt cycles for every step. Lane utilization
    is the share of the 1,024 lanes' cycles over the layer's steps that carry a term pair.
    """
    base = (16 if layer.act16 else 8) * (16 if layer.wgt16 else 8)
    acts = term_counts(inputs).astype(float)
    wgts = term_counts(layer.weights).astype(float)
    estimate = base / max(acts.mean() * wgts.mean(), 1e-9)
    measured = schedule.steps * base / max(schedule.stepping, 1)
    utilization = schedule.total_pairs / max(LANES * schedule.stepping, 1)
    return estimate, measured, utilization


class Case:
    """One test case: memory image, script and expectations."""

    def __init__(self, name, seed, latencies=None):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.lat = latencies or Latencies()
        self.memory = {}
        self.state = {}
        self.next_free = 0x1000
        self.script = []
        self.jobs = []
        self.layer_records = []
        self.writes = {}
        self.may_write = []
        self.may_read = []
        self.err_info = None
        self.total_tolerance = 0.03
        self.notes = []
        self.jobs_done = 0
        self.next_job = 0
        self.completed = []
        self.later_records = []

    # Memory

    def alloc(self, nbytes, align=64):
        addr = -(-self.next_free // align) * align
        self.next_free = addr + nbytes
        return addr

    def put_words(self, pairs):
        for word, data in pairs:
            self.memory[word] = data & 0xFFFFFFFFFFFFFFFF
            self.state[word] = data & 0xFFFFFFFFFFFFFFFF

    def put_map(self, addr, pitch, values, wide):
        self.put_words(map_words(addr, pitch, -(-values.shape[2] // (4 if wide else 8)),
                                 values, wide))

    def expect_write(self, word, data):
        self.writes.setdefault(word, []).append(data & 0xFFFFFFFFFFFFFFFF)
        self.state[word] = data & 0xFFFFFFFFFFFFFFFF

    # Jobs

    def add_job(self, layers, desc_addr=None, run=True, accepted=True, partial=False,
                axi_error=None, phase=0, push_time=0, place_weights=True):
        """Place descriptors and weights, and model the job from the current memory state.

        A job that is refused has accepted False. A job that is discarded before it starts
        has run False. A job cut short at an unknown point (abort, reset, injected error)
        has partial True, so its outputs and status records may be written but are not
        checked. axi_error is (layer index, code) for a layer whose transfers will fail.
        """
        if desc_addr is None:
            desc_addr = self.alloc(64 * len(layers))
        job_number = self.next_job & 0xFF
        if accepted:
            self.next_job += 1
        checks_passed = True
        for index, layer in enumerate(layers):
            prev = layers[index - 1] if index else None
            nxt = layers[index + 1] if index + 1 < len(layers) else None
            if layer.casout and nxt is not None:
                layer.next_s2 = nxt.s2
            checks_passed &= check_layer(layer, prev, nxt, index == 0, nxt is None) == CODE_OK
            addr = desc_addr + 64 * index
            words = layer.desc_words64()
            self.put_words((addr // 8 + k, words[k]) for k in range(4))
            self.put_words((addr // 8 + 4 + k, 0) for k in range(4))
            self.may_read.append((addr, addr + 32))
            if place_weights and checks_passed and layer.weights is not None:
                weight_words = layer.weight_words()
                self.put_words((layer.w_addr // 8 + k, w) for k, w in enumerate(weight_words))
                self.may_read.append((layer.w_addr, layer.w_addr + 8 * len(weight_words)))
            if not layer.casin and layer.in_addr:
                self.may_read.append((layer.in_addr, layer.in_addr + 8 * layer.in_h *
                                      max(layer.in_pitch, 1)))
            if partial:
                self.may_write.append((addr + 32, addr + 64))
                if not layer.casout:
                    self.may_write.append((layer.out_addr, layer.out_addr + 8 * layer.st_h *
                                           layer.out_pitch))
        job = {"desc_addr": desc_addr, "layers": list(layers), "number": job_number,
               "run": run and accepted and not partial, "push_time": push_time,
               "phase": phase, "schedules": []}
        self.jobs.append(job)
        if job["run"]:
            self._model_job(job, axi_error)
        return job

    def _model_job(self, job, axi_error):
        layers = job["layers"]
        previous_output = None
        job["inputs"] = []
        job["schedules"] = []
        job["codes"] = []
        for index, layer in enumerate(layers):
            prev = layers[index - 1] if index else None
            nxt = layers[index + 1] if index + 1 < len(layers) else None
            if layer.casout and nxt is not None:
                layer.next_s2 = nxt.s2
            code = check_layer(layer, prev, nxt, index == 0, nxt is None)
            failing_transfer = axi_error is not None and axi_error[0] == index
            if code == CODE_OK and failing_transfer:
                code = axi_error[1]
            job["codes"].append(code)
            if code != CODE_OK:
                self.err_info = code | index << 8 | (job["number"] & 0xFF) << 24
                if failing_transfer and not layer.casout:
                    self.may_write.append((layer.out_addr,
                                           layer.out_addr + 8 * layer.st_h * layer.out_pitch))
                break
            if layer.casin:
                inputs = previous_output
            elif layer.op == OP_FC:
                inputs = read_map(self.state, layer.in_addr, layer.in_pitch, 1, 1,
                                  layer.in_c, layer.act16)
            else:
                inputs = read_map(self.state, layer.in_addr, layer.in_pitch, layer.in_h,
                                  layer.in_w, layer.in_c, layer.act16)
            outputs = run_layer(layer, inputs)
            schedule = build_schedule(layer, inputs)
            job["inputs"].append(inputs)
            job["schedules"].append(schedule)
            if not layer.casout:
                for word, data in map_words(layer.out_addr, layer.out_pitch, layer.out_pix,
                                            outputs, layer.out16):
                    self.expect_write(word, data)
            previous_output = outputs
        if all(code == CODE_OK for code in job["codes"]) and len(job["codes"]) == len(layers):
            self.jobs_done += 1
            self.completed.append(job)

    # Cycle prediction and records

    def _predict(self):
        """Return predicted cycles per modelled layer, each phase starting from idle."""
        cycles = {}
        phases = sorted({job["phase"] for job in self.jobs if job["run"]})
        for phase in phases:
            runnable = [job for job in self.jobs
                        if job["run"] and job["phase"] == phase and job["schedules"]]
            if not runnable:
                continue
            jobs = [{"desc_addr": job["desc_addr"],
                     "layers": job["layers"][:len(job["schedules"])],
                     "schedules": job["schedules"], "push_time": job["push_time"]}
                    for job in runnable]

            # The descriptor that fails is fetched ahead as well
            failing = None
            for job in self.jobs:
                if not job["run"] or job["phase"] != phase:
                    continue
                if len(job["schedules"]) < len(job["layers"]):
                    if not job["schedules"]:
                        jobs.append({"desc_addr": job["desc_addr"], "layers": [],
                                     "schedules": [], "push_time": job["push_time"]})
                        failing = (len(jobs) - 1, 0)
                    else:
                        failing = (runnable.index(job), len(job["schedules"]))
                    break
            results = iter(JobModel(jobs, self.lat, failing).run())
            for job in runnable:
                for index in range(len(job["schedules"])):
                    cycles[(id(job), index)] = next(results)
        return cycles

    def finish(self):
        cycles = self._predict()
        for job in self.jobs:
            if not job["run"]:
                continue
            for index, schedule in enumerate(job["schedules"]):
                layer = job["layers"][index]
                predicted = cycles[(id(job), index)]
                estimate, measured, utilization = speedups(layer, job["inputs"][index],
                                                           schedule)
                record = {
                    "job": job["number"], "layer": index,
                    "desc": f"{job['desc_addr'] + 64 * index:x}",
                    "shape": describe(layer),
                    "code": 0, "steps": schedule.steps, "pairs": schedule.total_pairs,
                    "total": round(predicted.total), "stepping": schedule.stepping,
                    "dma_wait": round(predicted.dma_wait), "post_wait": round(predicted.post_wait),
                    "speedup_estimate": round(estimate, 3),
                    "speedup_measured": round(measured, 3),
                    "lane_utilization": round(utilization, 4),
                }
                self.layer_records.append(record)
                job.setdefault("records", []).append(record)
        return self

    # Output files

    def write(self, root):
        path = os.path.join(root, self.name)
        os.makedirs(path, exist_ok=True)
        with open(os.path.join(path, "mem.hex"), "w") as handle:
            previous = None
            for word in sorted(self.memory):
                if previous is None or word != previous + 1:
                    handle.write(f"@{word:x}\n")
                handle.write(f"{self.memory[word]:016x}\n")
                previous = word
        with open(os.path.join(path, "case.txt"), "w") as handle:
            handle.write(f"# {self.name}\n")
            for line in self.script:
                handle.write(line + "\n")
        expect = {
            "name": self.name,
            "seed": self.seed,
            "total_tolerance": self.total_tolerance,
            "err_info": None if self.err_info is None else f"{self.err_info:08x}",
            "jobs_done": self.jobs_done,
            "layers": self.layer_records,
            "writes": {f"{8 * word:x}": ",".join(f"{d:016x}" for d in data)
                       for word, data in sorted(self.writes.items())},
            "may_write": [[f"{lo:x}", f"{hi:x}"] for lo, hi in self.may_write],
            "may_read": [[f"{lo:x}", f"{hi:x}"] for lo, hi in merge_ranges(self.may_read)],
            "notes": self.notes,
        }
        if self.later_records:
            expect["records_after_error"] = [r["desc"] for r in self.later_records]
        with open(os.path.join(path, "expect.json"), "w") as handle:
            json.dump(expect, handle, indent=1)
        with open(os.path.join(path, "jobs.txt"), "w") as handle:
            handle.write(self.jobs_text())
        return path

    def jobs_text(self):
        """Return the completed jobs in order, each with the exact fields of its records.

        The testbench compares the records in memory with these whenever JOBS_DONE
        advances. A record line gives a layer after a failing one, whose record the
        testbench checks once the error drain has ended. Every field is hex.
        """
        lines = [f"# {self.name}: job descriptor and layers, then CODE STEPS STEPPING PAIRS"]
        for job in self.completed:
            lines.append(f"job {job['desc_addr']:x} {len(job['layers']):x}")
            for record in job["records"]:
                lines.append(f"layer {record['code']:x} {record['steps']:x} "
                             f"{record['stepping']:x} {record['pairs']:x}")
        for record in self.later_records:
            lines.append(f"record {record['desc']} {record['code']:x} {record['steps']:x} "
                         f"{record['stepping']:x} {record['pairs']:x}")
        return "\n".join(lines) + "\n"

    # Script helpers

    def standard_start(self, axi_seed=1, latency=None, ready=None):
        latency = self.lat.axi_latency if latency is None else latency
        ready = round(100 * self.lat.ready_rate) if ready is None else ready
        self.script += [
            f"axi {latency} {ready} {axi_seed}",
            "mem mem.hex",
            f"apb_rd {REG_ID:03x} 57464e50 ffffffff",
            f"apb_wr {REG_IRQ_ENABLE:03x} {IRQ_ALL:x}",
            f"apb_wr {REG_CTRL:03x} {CTRL_RUN:x}",
        ]

    def push(self, job):
        self.script.append(f"push {job['desc_addr']:x} {len(job['layers']):x}")

    def wait_budget(self):
        predicted = sum(r["total"] for r in self.layer_records) if self.layer_records else 0
        return 4 * predicted + 20000

    def line(self, text):
        self.script.append(text)

    def wait_irq(self, irq_bits, err_info=None, budget=None):
        """Wait for the interrupt, check the status bits and ERR_INFO, then clear them."""
        self.script += [
            f"wait_irq {budget or self.wait_budget()}",
            f"apb_rd {REG_IRQ_STATUS:03x} {irq_bits:x} f",
        ]
        if err_info is not None:
            self.script.append(f"apb_rd {REG_ERR_INFO:03x} {err_info:x} ff00ffff")
        self.script.append(f"apb_wr {REG_IRQ_STATUS:03x} f")

    def reset_counters(self):
        self.jobs_done = 0
        self.next_job = 0

    def finish_script(self, jobs_done=None):
        done = self.jobs_done if jobs_done is None else jobs_done
        self.script += [f"apb_rd {REG_JOBS_DONE:03x} {done:x} ffffffff", "dump dump.hex", "end"]

    def standard_end(self, irq_bits=0x1, clear=True):
        self.script += [
            f"wait_irq {self.wait_budget()}",
            f"apb_rd {REG_IRQ_STATUS:03x} {irq_bits:x} f",
            f"apb_rd {REG_JOBS_DONE:03x} {self.jobs_done:x} ffffffff",
        ]
        if self.err_info is not None:
            self.script.append(f"apb_rd {REG_ERR_INFO:03x} {self.err_info:x} ff00ffff")
        if clear:
            self.script.append(f"apb_wr {REG_IRQ_STATUS:03x} f")
        self.script += ["dump dump.hex", "end"]


def describe(layer):
    kind = {0: "conv", 1: "dw", 2: "fc"}.get(layer.op, "op3")
    bits = "".join(flag for flag, on in (("a16", layer.act16), ("w16", layer.wgt16),
                                           ("o16", layer.out16), ("relu", layer.relu),
                                           ("pool", layer.pool), ("s2", layer.stride2)) if on)
    if layer.op == OP_FC:
        return f"fc {layer.in_c}->{layer.out_c} {bits}".strip()
    return (f"{kind}{layer.kh}x{layer.kw} {layer.in_h}x{layer.in_w}x{layer.in_c}->"
            f"{layer.st_h}x{layer.st_w}x{layer.out_c} {bits}").strip()


def merge_ranges(ranges):
    merged = []
    for lo, hi in sorted(ranges):
        if merged and lo <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], hi)
        else:
            merged.append([lo, hi])
    return [tuple(r) for r in merged]
