from pathlib import Path

import pytest

from common.ydm_runner import RTL, run
from ecc_code import COLUMNS, ROW_MASKS, UNCORRECTABLE, all_pairs, decode, encode, flip

HERE = Path(__file__).resolve().parent
PACKAGES = [RTL / "pkg/ydm_pkg.sv", RTL / "pkg/ydm_ecc_pkg.sv"]


def test_code_definition():
    """The model's code has the properties the definition states."""
    assert COLUMNS[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
    assert COLUMNS[56:] == [0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F]
    assert len(set(COLUMNS)) == 64 and all(bin(c).count("1") % 2 for c in COLUMNS)
    assert [bin(mask).count("1") for mask in ROW_MASKS] == [26] * 8
    for first, second in all_pairs():
        assert decode(*flip(*flip(0, encode(0), first), second))[1] == UNCORRECTABLE


@pytest.mark.parametrize("registered", [1, 0])
def test_ecc_enc(registered):
    run(f"ecc_enc_r{registered}", "ydm_ecc_enc", "enc_tests",
        sources=PACKAGES + [RTL / "chan/ydm_ecc_enc.sv"], parameters={"REGISTERED": registered},
        test_dir=HERE, extra_env={"ECC_ENC_REGISTERED": str(registered)})


def test_ecc_dec():
    run("ecc_dec", "ydm_ecc_dec", "dec_tests", sources=PACKAGES + [RTL / "chan/ydm_ecc_dec.sv"],
        test_dir=HERE)
