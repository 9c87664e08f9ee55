"""Radar chain cycle model"""

import math

# Bus conditions of the performance figures
AXI_LATENCY = 40
BEAT_RATE = 0.8
HANDSHAKE = 1.0 / BEAT_RATE

# FFT latency is M plus this constant, calibrated on the reference frame's range pass.
FFT_EXTRA = 17

# Pipeline delays of the units
CUBE_READ = 2
MAP_READ = 2
WINDOW_PIPE = 3
POWER_PIPE = 6
CFAR_SWEEP_GAP = 9
CFAR_DONE = 17
ANGLE_READ = 3
PASS_GAP = 2


def fft_latency(size):
    return size + FFT_EXTRA


def read_time(beats):
    """Cycles from the first read request of a region to its last beat."""
    return HANDSHAKE + AXI_LATENCY + beats / BEAT_RATE


class Prediction:
    def __init__(self):
        self.window = 0.0
        self.range_end = 0.0
        self.doppler_end = 0.0
        self.cfar_end = 0.0
        self.angle_end = 0.0

    def fields(self):
        """CYC_RANGE, CYC_DOPPLER, CYC_CFAR and CYC_ANGLE as integers."""
        return tuple(int(round(v)) for v in
                     (self.range_end, self.doppler_end, self.cfar_end, self.angle_end))


def window_load(desc):
    beats = desc["n"] // 4 + max(1, desc["d"] // 4)
    return read_time(beats) + PASS_GAP


def range_pass(desc, start, tick_times=None):
    """End of the range pass. tick_times[k] is the cycle, from the frame's
    start, at which the tick that pays chirp k arrives (None: credits ready)."""
    n, d_count, c_count = desc["n"], desc["d"], desc["c"]
    sample_bytes = 4 if desc["cplx"] else 2
    beats_per_chunk = n * sample_bytes / 8
    chunk_cycles = max(n, beats_per_chunk / BEAT_RATE)
    stream = start + HANDSHAKE + AXI_LATENCY
    for k in range(d_count):
        if tick_times is not None and tick_times[k] is not None:
            stream = max(stream, tick_times[k] + 1 + HANDSHAKE + AXI_LATENCY)
        stream += c_count * chunk_cycles
    return stream + WINDOW_PIPE + fft_latency(n) + PASS_GAP


def doppler_pass(desc, start):
    """End of the Doppler pass with the two-row map buffer.

    A row's half is freed when the DMA has taken its last beat, which it
    takes at one beat per cycle once the row is handed over.
    """
    d_count, c_count, rb = desc["d"], desc["c"], desc["rb"]
    latency = CUBE_READ + WINDOW_PIPE + fft_latency(d_count) + POWER_PIPE
    handed = []
    freed = []
    stream = start
    for r in range(rb):
        if r >= 2:
            stream = max(stream, freed[r - 2])
        stream += c_count * d_count
        handed.append(stream + latency)
        take_start = max(handed[r], freed[r - 1] if r else 0.0)
        freed.append(take_start + d_count)
    return handed[-1] + PASS_GAP


def cfar_times(desc, start, detections):
    """End of the CFAR pass and the arrival time of each detection.

    One stream of map reads serves both sweeps; the cell under test is
    G + T reads behind the newest one.
    """
    rb, d_count = desc["rb"], desc["d"]
    span = desc["g"] + desc["t"]
    time = start + MAP_READ
    if desc["dir"] & 1:
        time += rb * d_count + span + CFAR_SWEEP_GAP
    line = d_count + 2 * span if desc["dir"] & 2 else d_count
    lag = 2 * span if desc["dir"] & 2 else span
    arrivals = [time + r * line + d + lag + MAP_READ for r, d in detections]
    end = time + rb * line + span + CFAR_DONE
    return end, arrivals


def angle_pass(desc, cfar_end, arrivals):
    """End of the angle pass: NA cycles per record and one tail."""
    na = desc["na"]
    if not arrivals:
        return cfar_end
    free = 0.0
    for arrival in arrivals:
        begin = max(arrival + ANGLE_READ, free)
        free = begin + na
    return max(cfar_end, free + fft_latency(na) + PASS_GAP)


def predict(desc, detections, tick_times=None):
    """Predict the cycle fields of a frame.

    detections: (r, d) of the records written, in order.
    """
    prediction = Prediction()
    prediction.window = window_load(desc)
    prediction.range_end = range_pass(desc, prediction.window, tick_times)
    prediction.doppler_end = doppler_pass(desc, prediction.range_end)
    prediction.cfar_end, arrivals = cfar_times(desc, prediction.doppler_end, detections)
    prediction.angle_end = angle_pass(desc, prediction.cfar_end, arrivals)
    return prediction


def predict_result(result, tick_times=None):
    cells = [(det["r"], det["d"]) for det in result.detections]
    return predict(result.desc, cells, tick_times)


def frame_timeout(prediction, margin=3.0):
    """A generous cycle budget for a poll that waits for the frame's end."""
    return int(math.ceil(prediction.angle_end * margin)) + 2000
