#!/usr/bin/env python3
# =============================================================================
# targets.py : bits per hit and link load
# =============================================================================

import argparse
import sys
from collections import defaultdict

import numpy as np

import event as ev
import params
import stimulus
from link import LinkModel
from trig import FLAG_NAMES, Event, pixel_hits

BITS_PER_HIT_MAX = 14.0
LINK_PAYLOAD     = params.LANES * params.LANE_W * 64 / 66


def measure(n_ccol=6, n_crow=48, crossings=50000, seed=1, window=1, latency=500, link=True):
    geometry = params.Geometry(n_ccol, n_crow)
    rng = np.random.default_rng(seed)
    pulses = stimulus.draw_clusters(rng, geometry, 0, crossings - 1)
    waveforms = defaultdict(list)
    for n, col, row, length in pulses:
        waveforms[(col, row)].append((n, n + length - 1))
    by_crossing = defaultdict(list)
    for hit in pixel_hits(waveforms, {}, []):
        by_crossing[hit.crossing].append(hit)

    # Triggers whose window lies inside the run, at 1 MHz
    triggers = stimulus.draw_trigger_crossings(rng, 0, crossings - window)
    events = []
    for index, crossing in enumerate(triggers):
        event = Event(label=index % 256, bcid=crossing % params.BCID_MOD, trig_cnt=index % 65536,
                      crossing=crossing, window=window, flags=dict.fromkeys(FLAG_NAMES, False))
        event.frames = [by_crossing[crossing + f] for f in range(window)]
        events.append(event)

    encoded = [ev.encode(event) for event in events]
    bits = sum(len(e) for e in encoded)
    hits = sum(event.hits for event in events)
    result = {
        "crossings":        crossings,
        "pixel hits":       sum(len(v) for v in by_crossing.values()),
        "hits per crossing": sum(len(v) for v in by_crossing.values()) / crossings,
        "triggers":         len(events),
        "hits in events":   hits,
        "encoded bits":     bits,
        "bits per hit":     bits / hits if hits else float("inf"),
        "bits per event":   bits / len(events) if events else 0.0,
        "payload load %":   100.0 * bits / (crossings * LINK_PAYLOAD),
    }

    if link:
        lanes = LinkModel(align_period=1024, scramble=False)
        arrivals = defaultdict(list)
        for event, bits_of in zip(events, encoded):
            arrivals[event.crossing + latency].append(bits_of)
        for t in range(crossings + latency):
            for bits_of in arrivals.get(t, ()):
                lanes.offer_event(bits_of)
            lanes.advance_blocks(t)
        total = sum(lanes.blocks.values())
        result["data blocks"] = lanes.blocks["data"]
        result["block load %"] = 100.0 * lanes.blocks["data"] / total
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description="Bits per pixel hit and link load on the 48-column slice")
    parser.add_argument("--crossings", type=int, default=50000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    result = measure(crossings=args.crossings, seed=args.seed)
    for name, value in result.items():
        text = f"{value:.2f}" if isinstance(value, float) else str(value)
        print(f"{name:<20} {text:>12}")
    if result["bits per hit"] > BITS_PER_HIT_MAX:
        print(f"FAIL bits per hit {result['bits per hit']:.2f} above {BITS_PER_HIT_MAX}")
        return 1
    print(f"PASS bits per hit {result['bits per hit']:.2f} at most {BITS_PER_HIT_MAX}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
