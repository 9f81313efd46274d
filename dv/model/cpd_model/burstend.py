# =============================================================================
# burstend.py : drawn cases of a burst after a burst's end
# =============================================================================

import argparse
import json
import os
import random
import sys

from . import top

# -----------------------------------------------------------------------------
# Ranges
# -----------------------------------------------------------------------------
NB_RANGE     = (0.0, 0.05)
NS_RANGE     = (3.0, 6.0)
PPM_RANGE    = (-45.0, 45.0)
LEAD_RANGE   = (600, 1100)
TAIL_SLOTS   = 16000

# Gaps in slots from the last slot of the first burst to the preamble of the
# second. 6,100 puts the second preamble just after the preset of a fold that
# holds the first burst's last symbols, 12,000 and 40,000 put that preset in
# a gap with no burst on air.
GAPS         = (0, 200, 2000, 6100, 12000, 40000)
SPEC_COUNTS  = {"SYNCS": 2, "BURSTS": 2, "SYNC_MISSES": 0, "HDR_FAILED": 0, "TRUNCATED": 0}


def draw(seed):
    rng = random.Random(f"burst-end-{seed}")
    link = {"ns": round(rng.uniform(*NS_RANGE), 2),
            "nb": round(rng.uniform(*NB_RANGE), 4),
            "ppm": round(rng.uniform(*PPM_RANGE), 1)}
    first = {"m_code": 0, "rate_code": rng.randrange(3), "codewords": 1}
    second = {"m_code": 0, "rate_code": rng.randrange(3), "codewords": 1,
              "gap_slots": rng.choice(GAPS)}

    # the second burst on its own level and rate offset in half the cases
    if rng.random() < 0.5:
        second["ns"] = round(rng.uniform(*NS_RANGE), 2)
        second["ppm"] = round(rng.uniform(*PPM_RANGE), 1)
    return {
        "name": f"burst-end-{seed}",
        "seed": f"burst-end-{seed}",
        "init_seed": rng.randrange(1, 1 << 16),
        "forced_timing": False,
        "early_stop": True,
        "counters": True,
        "search_reads": True,
        "spec_presets": 2,
        "spec_counts": dict(SPEC_COUNTS),
        "spec_records": [[0, 0], [1, 0]],
        "link": link,
        "lead_cycles": rng.randint(*LEAD_RANGE),
        "tail_slots": TAIL_SLOTS,
        "bursts": [first, second],
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description="Draw and expand a case of a burst after a"
                                     " burst's end.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    case = draw(args.seed)
    with open(os.path.join(args.out, "case.json"), "w") as out:
        json.dump(case, out, indent=2)
        out.write("\n")
    top.Scenario(json.loads(json.dumps(case)), args.out).run()
    return 0


if __name__ == "__main__":
    sys.exit(main())
