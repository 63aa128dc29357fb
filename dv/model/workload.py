import argparse
import json
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from avp_model import fields as F  # noqa: E402
from avp_model.crc import crc32_words  # noqa: E402

OCCUPANCY = {
    "full": (96, 48),
    "typical": (56, 28),
    "quarter": (24, 12),
    "power": (30, 15),
    "overflow": (112, 60),
    "pileup": (88, 16),
    "dense": (96, 12),
}

# GEOMETRY AND PILEUP, hardware units
REGION_HALF_ETA = 160
REGION_HALF_PHI = 160
JET_SPREAD = 25
BEAM_SIGMA_Z = 120
TRACK_SIGMA_Z = 2.0
PILEUP_VERTICES = 60
HARD_SCATTER_SHARE = 0.3
PT_CAP_GEV = 400.0


def wrap_phi(phi):
    return (phi + 720) % 1440 - 720


def clamp(value, low, high):
    return max(low, min(high, value))


def power_law_pt(rng, minimum_gev, index):
    gev = minimum_gev * (1.0 - rng.random()) ** (-1.0 / (index - 1.0))
    return clamp(int(round(min(gev, PT_CAP_GEV) / F.PT_GEV)), 1, 0xFFFF)


class RegionGenerator:
    """Hard-scatter jet over many pileup vertices, deterministic from a seed."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.number = 0

    def _vertices(self):
        rng = self.rng
        hard = rng.gauss(0.0, BEAM_SIGMA_Z / 3)
        pileup = [rng.gauss(0.0, BEAM_SIGMA_Z) for _ in range(PILEUP_VERTICES)]
        return hard, pileup

    def _position(self, center_eta, center_phi, spread=None):
        rng = self.rng
        if spread is None:
            eta = center_eta + rng.randint(-REGION_HALF_ETA, REGION_HALF_ETA)
            phi = center_phi + rng.randint(-REGION_HALF_PHI, REGION_HALF_PHI)
        else:
            eta = center_eta + int(round(rng.gauss(0.0, spread)))
            phi = center_phi + int(round(rng.gauss(0.0, spread)))
        return clamp(eta, -2048, 2047), wrap_phi(phi)

    def _word(self, pt, eta, phi, z0, ident):
        rng = self.rng
        return F.pack(pt, eta, phi, clamp(int(round(z0)), -512, 511), ident,
                      quality=rng.randrange(32), reserved=rng.randrange(64))

    def candidates(self, charged, neutral, center_eta=None, center_phi=None):
        rng = self.rng
        if center_eta is None:
            center_eta = rng.randint(-573, 573)
        if center_phi is None:
            center_phi = rng.randint(-720, 719)
        hard, pileup = self._vertices()
        jet_eta, jet_phi = self._position(center_eta, center_phi, spread=REGION_HALF_ETA / 3)
        words = []

        # CHARGED
        for _ in range(charged):
            if rng.random() < HARD_SCATTER_SHARE:
                eta, phi = self._position(jet_eta, jet_phi, JET_SPREAD)
                pt, z0 = power_law_pt(rng, 2.0, 2.5), rng.gauss(hard, TRACK_SIGMA_Z)
            else:
                eta, phi = self._position(center_eta, center_phi)
                pt, z0 = power_law_pt(rng, 0.5, 3.5), rng.gauss(rng.choice(pileup), TRACK_SIGMA_Z)
            ident = rng.choices([F.ID_CHHAD, F.ID_ELE, F.ID_MU], weights=[8, 1, 1])[0]
            words.append(self._word(pt, eta, phi, z0, ident))

        # NEUTRAL
        for _ in range(neutral):
            if rng.random() < HARD_SCATTER_SHARE:
                eta, phi = self._position(jet_eta, jet_phi, JET_SPREAD)
                pt = power_law_pt(rng, 1.5, 2.5)
            else:
                eta, phi = self._position(center_eta, center_phi)
                pt = power_law_pt(rng, 0.5, 3.5)
            ident = rng.choice([F.ID_PHOTON, F.ID_NEHAD])
            words.append(self._word(pt, eta, phi, rng.randint(-512, 511), ident))

        rng.shuffle(words)
        return words

    def region(self, occupancy="typical", center_phi=None, number=None, center_eta=None):
        charged, neutral = OCCUPANCY[occupancy]
        words = self.candidates(charged, neutral, center_eta=center_eta, center_phi=center_phi)
        if number is None:
            number = self.number
        self.number = (number + 1) % 256
        return {"number": number, "occupancy": occupancy, "words": words}

    # CORNER CASES
    # The added charged carry most of the region's pT at z0 = 0, so they set the
    # vertex and are primary-vertex charged under any window.
    def phi_seam(self):
        region = self.region("quarter", center_phi=-720)
        region["words"] += [
            F.pack(40, 100, 715, 0, F.ID_PHOTON, 1),
            F.pack(400, 104, -716, 0, F.ID_CHHAD, 2),
            F.pack(400, 60, -700, 0, F.ID_CHHAD, 2),
        ]
        region["occupancy"] = "phi_seam"
        return region

    def lonely_neutral(self):
        region = self.region("quarter")
        words = [w for w in region["words"] if not (F.Candidate(w).ident & 4)]
        far = F.Candidate(words[0])
        words.append(F.pack(77, clamp(far.eta + 1500 if far.eta < 0 else far.eta - 1500, -2048, 2047),
                            wrap_phi(far.phi + 720), 0, F.ID_NEHAD, 3))
        region["words"] = words
        region["occupancy"] = "lonely_neutral"
        return region

    def floor_pair(self):
        region = self.region("quarter")
        anchor = F.Candidate(region["words"][0])
        region["words"] += [
            F.pack(400, anchor.eta, anchor.phi, 0, F.ID_CHHAD, 4),
            F.pack(50, clamp(anchor.eta + 1, -2048, 2047), anchor.phi, 0, F.ID_PHOTON, 4),
        ]
        region["occupancy"] = "floor_pair"
        return region


# FRAMES
def lane_split(words, lanes=F.LANES, rng=None):
    """Deal the words to the lanes in turn, or at random with rng."""
    split = [[] for _ in range(lanes)]
    for position, word in enumerate(words):
        lane = rng.randrange(lanes) if rng is not None else position % lanes
        split[lane].append(word)
    return split


def frame(number, words, upper=0, corrupt=False):
    header = F.header_word(number, upper)
    crc = crc32_words([header] + list(words))
    if corrupt:
        crc ^= 1
    trailer = ((upper & 0xFFFFFFFF) << 32) | crc
    return [header] + list(words) + [trailer]


def region_frames(region, lanes=F.LANES, rng=None):
    split = lane_split(region["words"], lanes, rng)
    return [frame(region["number"], words, upper=(rng.getrandbits(56) if rng else 0)) for words in split]


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write generated regions as JSON.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4)
    parser.add_argument("--occupancy", choices=sorted(OCCUPANCY) + ["phi_seam", "lonely_neutral", "floor_pair"],
                        default="typical")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args(argv)

    generator = RegionGenerator(args.seed)
    regions = []
    for _ in range(args.count):
        if args.occupancy in OCCUPANCY:
            region = generator.region(args.occupancy)
        else:
            region = getattr(generator, args.occupancy)()
        regions.append({"number": region["number"], "occupancy": region["occupancy"],
                        "words": [f"{word:016x}" for word in region["words"]]})
    args.output.write_text(json.dumps({"seed": args.seed, "regions": regions}, indent=1) + "\n")


def load_cases(path):
    data = json.loads(Path(path).read_text())
    return [{"number": r["number"], "occupancy": r["occupancy"], "words": [int(w, 16) for w in r["words"]]}
            for r in data["regions"]]


if __name__ == "__main__":
    main()
