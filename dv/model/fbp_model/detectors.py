from dataclasses import dataclass

import numpy as np

from .codes import START_DROP, SWAP_KEEP, SWAP_DROP

DETS_PER_ROUND = 96
SINCE_MAX = 7


@dataclass
class FormedRound:
    round: int
    profile: int
    phase: int
    since_start: int
    since_swap: int
    detectors: np.ndarray
    enables: np.ndarray
    stamp: int = 0


def form_round(definitions, outcomes, r, start, swap):
    """Detectors of round r from its phase's definitions.

    outcomes maps a round number to its 288 check outcomes. Rounds are plain integers here,
    the modulo 2^16 comparison only matters at the ports.
    """
    values = np.zeros(DETS_PER_ROUND, np.uint8)
    enables = np.zeros(DETS_PER_ROUND, np.uint8)
    for d, terms in enumerate(definitions):
        value = 0
        enabled = True
        for term in terms:
            source = r - term.offset
            if source < start:
                if term.start_rule == START_DROP:
                    continue
                enabled = False
                break
            if source < swap:
                if term.swap_rule == SWAP_DROP:
                    continue
                if term.swap_rule != SWAP_KEEP:
                    enabled = False
                    break
            value ^= int(outcomes[source][term.check])
        if enabled:
            values[d] = value
            enables[d] = 1
    return values, enables


def form_rounds(profiles, selection, outcomes, start):
    """Form every round of one experiment.

    selection lists (round, profile, phase, swap boundary) for each round in order.
    """
    formed = []
    for r, profile, phase, swap in selection:
        definitions = profiles[profile].phases[phase].detectors
        values, enables = form_round(definitions, outcomes, r, start, swap)
        formed.append(FormedRound(r, profile, phase, min(r - start, SINCE_MAX), min(r - swap, SINCE_MAX), values, enables))
    return formed
