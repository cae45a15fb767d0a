#!/usr/bin/env python3
# ============================================================================
# sync_loop_model.py : cycle model of the test network's sync loop
# ============================================================================

import argparse
import math
import random
import sys

# ============================================================================
# Network
# ============================================================================

PERIOD_NS     = 20000.0
MAX_TX_DELAY  = 4000.0
COMP_DELAY    = 5000.0
SLEW_LIMIT    = 244.0e-6
RATE_LIMIT    = 500.0e-6
CHIP_STEP_MAX = 73.2e-6
MEAN_RATE_MAX = 100.0
PRECISION_NS  = 100.0
CORE_PERIOD_NS = 5.0 / 3.0

# Oscillator offsets in ppm, as in the network testbench
OSCILLATOR_PPM = {
    "SW0": 62.0,
    "SW1": -38.0,
    "SW2": 91.0,
    "ES0": -97.0,
    "ES1": 12.0,
    "ES2": -55.0,
    "ES3": 99.0,
    "ES4": -8.0,
}

COMPRESSION_MASTER = "SW1"
CLIENTS            = ("SW0", "SW2")
MASTERS            = ("ES0", "ES1", "ES2", "ES3", "ES4")

# Switch that relays a node's frames to and from the CM, and the cable
# between the master and its switch
RELAY = {"ES0": "SW0", "ES1": "SW0", "ES2": None, "ES3": "SW2", "ES4": "SW2"}
ES_CABLE_NS = {"ES0": 5, "ES1": 230, "ES2": 120, "ES3": 480, "ES4": 60}

# Timing errors, uniform within +/- these bounds, in ns
LAUNCH_ERROR  = 1.6
CORE_ERROR    = 0.83
STAMP_ERROR   = 0.84
MASTER_ERROR  = 1.6


def chip_gain(shift):
    """Client rate gain per unit of offset / SYNC_PERIOD for a RATE shift."""
    msb = int(math.log2(PERIOD_NS))
    nominal_increment = round(CORE_PERIOD_NS * 2.0 ** 32)
    return 2.0 ** 16 * 2.0 ** shift / 2.0 ** msb / nominal_increment * PERIOD_NS


def uniform(bound):
    return random.uniform(-bound, bound)


# ============================================================================
# Clock of one node
# ============================================================================

class Clock:
    def __init__(self, name):
        self.name      = name
        self.offset    = 0.0
        self.rate      = 0.0
        self.slew_left = 0.0
        self.ppm       = OSCILLATOR_PPM[name] * 1.0e-6

    def advance(self, elapsed):
        self.offset += elapsed * ((1.0 + self.ppm) * (1.0 + self.rate) - 1.0)
        moved = min(abs(self.slew_left), SLEW_LIMIT * elapsed)
        moved = math.copysign(moved, self.slew_left)
        self.offset    += moved
        self.slew_left -= moved

    def rate_ppm(self):
        return ((1.0 + self.ppm) * (1.0 + self.rate) - 1.0) * 1.0e6


# ============================================================================
# Loop
# ============================================================================

def path_errors(short_ns):
    """Constant errors of the IN and CP paths for registers short_ns short."""
    def register_error(cable):
        return min(cable, short_ns)

    inbound = {}
    outbound = {}
    for master in MASTERS:
        error = register_error(ES_CABLE_NS[master])
        if RELAY[master]:
            error += short_ns
        inbound[master] = error
        outbound[master] = short_ns if RELAY[master] else 0.0
    for client in CLIENTS:
        outbound[client] = short_ns
    return inbound, outbound


def run(rule, cycles, short_ns, seed, master_gain, client_gain, warmup):
    random.seed(seed)
    clocks = {name: Clock(name) for name in OSCILLATOR_PPM}
    cm = clocks[COMPRESSION_MASTER]
    inbound, outbound = path_errors(short_ns)
    bias = 0.0
    full_count = 0

    # Every node starts where its first CP step puts it
    for name in MASTERS + CLIENTS:
        clocks[name].offset = cm.offset - outbound[name]

    mean_rates = []
    spreads = []
    at_limit = 0
    for cycle in range(cycles):
        for clock in clocks.values():
            clock.advance(MAX_TX_DELAY)

        # IN frames and the midpoint of k = 1
        deviations = []
        for master in MASTERS:
            error = uniform(MASTER_ERROR) + uniform(STAMP_ERROR)
            if RELAY[master]:
                error += uniform(LAUNCH_ERROR) + uniform(STAMP_ERROR)
            deviations.append(cm.offset - clocks[master].offset + error + inbound[master])
        deviations.sort()
        midpoint = (deviations[1] + deviations[-2]) / 2.0

        # CM correction M
        if rule == "bias":
            correction = midpoint - bias if full_count >= 2 else 0.0
            if full_count == 1:
                bias = midpoint
            elif full_count >= 2:
                bias += (midpoint - bias) / 64.0
            full_count += 1
        else:
            correction = 0.0
        correction = float(round(correction))

        for clock in clocks.values():
            clock.advance(COMP_DELAY)

        # CP to every master and client
        launch = uniform(CORE_ERROR) + uniform(LAUNCH_ERROR)
        reference = cm.offset
        cm.slew_left = -correction
        for name in MASTERS + CLIENTS:
            node = clocks[name]
            error = launch + uniform(STAMP_ERROR)
            if RELAY.get(name):
                error += uniform(LAUNCH_ERROR) + uniform(STAMP_ERROR)
            offset = reference - correction - node.offset - error - outbound[name]
            node.slew_left = offset
            if name in MASTERS:
                node.rate += master_gain * offset / PERIOD_NS
            else:
                change = client_gain * offset / PERIOD_NS
                node.rate += max(-CHIP_STEP_MAX, min(CHIP_STEP_MAX, change))
            node.rate = max(-RATE_LIMIT, min(RATE_LIMIT, node.rate))
            if abs(node.rate) >= RATE_LIMIT:
                at_limit += 1

        for clock in clocks.values():
            clock.advance(PERIOD_NS - MAX_TX_DELAY - COMP_DELAY)

        if cycle >= warmup:
            rates = [clock.rate_ppm() for clock in clocks.values()]
            offsets = [clock.offset for clock in clocks.values()]
            mean_rates.append(sum(rates) / len(rates))
            spreads.append(max(offsets) - min(offsets))

    return {
        "mean_low": min(mean_rates),
        "mean_high": max(mean_rates),
        "spread": max(spreads),
        "at_limit": at_limit,
    }


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Cycle model of the network's sync loop")
    parser.add_argument("--rule", choices=("reference", "bias"), default="reference",
                        help="reference: the CM never corrects; bias: the CM slews by "
                        "the midpoint less its bias estimate")
    parser.add_argument("--cycles", type=int, default=400)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--warmup", type=int, default=0)
    parser.add_argument("--master-gain", type=float, default=0.125,
                        help="rate change of a master per unit of offset / SYNC_PERIOD")
    parser.add_argument("--client-gain", type=float, default=chip_gain(13),
                        help="rate change of a client per unit of offset / SYNC_PERIOD")
    args = parser.parse_args()

    failed = False
    print("%-6s %-9s %9s %9s %9s %8s" % ("short", "rule", "mean_low", "mean_high", "spread",
                                         "at_limit"))
    for short_ns in (0, 20):
        results = [run(args.rule, args.cycles, short_ns, seed, args.master_gain,
                       args.client_gain, args.warmup) for seed in range(1, args.seeds + 1)]
        low = min(result["mean_low"] for result in results)
        high = max(result["mean_high"] for result in results)
        spread = max(result["spread"] for result in results)
        at_limit = sum(result["at_limit"] for result in results)
        print("%-6d %-9s %9.1f %9.1f %9.2f %8d" % (short_ns, args.rule, low, high, spread,
                                                   at_limit))
        if low < -MEAN_RATE_MAX or high > MEAN_RATE_MAX or spread > PRECISION_NS or at_limit:
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
