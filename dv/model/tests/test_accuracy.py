import pytest
from scipy import stats

from avp_model import Record, process_region, standard_cdf_table
from avp_model import floatpath
from helpers import DEFAULT_IVARS, DEFAULT_MEANS, index_candidates
from workload import RegionGenerator


def generated_results(seed, occupancies, count, amode=False):
    generator = RegionGenerator(seed)
    record = Record(bypass=False, amode=amode, cdf=standard_cdf_table(), pu_means=DEFAULT_MEANS,
                    pu_ivars=DEFAULT_IVARS)
    results = []
    for position in range(count):
        region = generator.region(occupancies[position % len(occupancies)])
        charged, neutral = index_candidates(region["words"])
        results.append(process_region(region["number"], charged, neutral, record))
    return results


@pytest.mark.parametrize("x", [1e-6, 1e-3, 0.1, 1.0, 3.84, 20.0])
def test_closed_form_matches_scipy(x):
    assert floatpath.weight_closed_form(x ** 0.5 + 8.7890625, 9000, 65536) == pytest.approx(
        stats.chi2.cdf(x, 1), abs=1e-12)


@pytest.mark.parametrize("amode", [False, True])
def test_weights_and_alpha_within_targets(amode):
    results = generated_results(21, ["full", "typical", "quarter", "power"], 80, amode)
    shares = floatpath.accuracy(results)
    print(f"\nneutrals {shares['neutrals']}, in cone {shares['in_cone']}, "
          f"weight share {shares['weight_share']:.4f}, alpha share {shares['alpha_share']:.4f}, "
          f"worst weight {shares['worst_weight'] * 256:.2f}/256, worst alpha {shares['worst_alpha']:.4f}")
    assert shares["in_cone"] > 1000
    assert shares["weight_share"] >= 0.99
    assert shares["alpha_share"] >= 0.99
