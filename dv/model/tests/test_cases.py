import json
import re
from pathlib import Path

import pytest

import workload

REPO_ROOT = Path(__file__).resolve().parents[3]
CASES = REPO_ROOT / "dv" / "tests" / "cases"
COMMAND = re.compile(r"``python3 dv/model/workload.py (.+?) --output dv/tests/cases/(\S+)``")


def commands():
    text = (CASES / "README.rst").read_text()
    return COMMAND.findall(text)


def test_every_case_file_has_a_command():
    listed = {name for _, name in commands()}
    assert listed == {path.name for path in CASES.glob("*.json")}


@pytest.mark.parametrize("arguments,name", commands())
def test_case_file_matches_generator(tmp_path, arguments, name):
    output = tmp_path / name
    workload.main(arguments.split() + ["--output", str(output)])
    assert json.loads(output.read_text()) == json.loads((CASES / name).read_text())


def weigh_case(name):
    from avp_model import Record, process_region, standard_cdf_table
    from helpers import index_candidates

    region = workload.load_cases(CASES / name)[0]
    charged, neutral = index_candidates(region["words"])
    record = Record(bypass=False, cdf=standard_cdf_table())
    return process_region(region["number"], charged, neutral, record)


def test_lonely_neutral_case_has_no_neighbor():
    result = weigh_case("lonely_neutral.json")
    assert [n.in_cone for n in result.neutrals] == [False]
    assert result.neutrals[0].kept and result.neutrals[0].weight == 0


def test_seam_case_pairs_across_the_seam():
    result = weigh_case("phi_seam.json")
    seam = [n for n in result.neutrals if n.candidate.phi == 715][0]
    assert any(entry.phi == -716 for entry in seam.pairs)


def test_floor_case_has_a_pair_inside_the_floor():
    from avp_model import numeric as N

    result = weigh_case("floor_pair.json")
    photon = [n for n in result.neutrals if n.candidate.pt == 50 and n.candidate.ident == 4][-1]
    assert any(N.delta_r2(photon.candidate.eta, photon.candidate.phi, e.eta, e.phi) < 4 for e in photon.pairs)
