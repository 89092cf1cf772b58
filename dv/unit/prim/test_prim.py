from pathlib import Path

import pytest

from common.ydm_runner import RTL, run

HERE = Path(__file__).resolve().parent
MACRO_MODELS = ["asap7/fakeregfile_32x46.sv", "asap7/fakeregfile_64x64.sv",
                "asap7/fakeregfile_128x64.sv"]
MAPPED = ["ydm_ram_1r1w.sv", "ydm_ram_regfile_asap7.sv", *MACRO_MODELS]
FIFO_HEAD = ["ydm_fifo_head.sv", HERE / "tb_fifo_head.sv"]

# name: (top, test module, sources, parameters, defines)
CONFIGS = {
    "fifo_d1": ("ydm_fifo", "test_fifo", ["ydm_fifo.sv"], {"DEPTH": 1}, ()),
    "fifo_d3": ("ydm_fifo", "test_fifo", ["ydm_fifo.sv"], {"DEPTH": 3}, ()),
    "fifo_d4": ("ydm_fifo", "test_fifo", ["ydm_fifo.sv"], {"DEPTH": 4}, ()),
    "fifo_head_d1": ("tb_fifo_head", "test_fifo", FIFO_HEAD, {"DEPTH": 1}, ()),
    "fifo_head_d3": ("tb_fifo_head", "test_fifo", FIFO_HEAD, {"DEPTH": 3}, ()),
    "fifo_head_d4": ("tb_fifo_head", "test_fifo", FIFO_HEAD, {"DEPTH": 4}, ()),
    "skid": ("ydm_skid", "test_skid", ["ydm_skid.sv"], {}, ()),
    "age_d2": ("ydm_age_matrix", "test_age_matrix", ["ydm_age_matrix.sv"], {"DEPTH": 2}, ()),
    "age_d6": ("ydm_age_matrix", "test_age_matrix", ["ydm_age_matrix.sv"], {"DEPTH": 6}, ()),
    "rr_n1": ("ydm_rr_arb", "test_rr_arb", ["ydm_rr_arb.sv"], {"N": 1}, ()),
    "rr_n5": ("ydm_rr_arb", "test_rr_arb", ["ydm_rr_arb.sv"], {"N": 5}, ()),
    "reset_sync": ("ydm_reset_sync", "test_reset_sync", ["ydm_reset_sync.sv"], {}, ()),
    "ram_flops": ("ydm_ram_1r1w", "test_ram", ["ydm_ram_1r1w.sv"], {"DEPTH": 24, "WIDTH": 40}, ()),
    "ram_small_mapped": ("ydm_ram_1r1w", "test_ram", MAPPED, {"DEPTH": 16, "WIDTH": 256},
                         ("YDM_ASAP7_MACROS",)),
    "ram_64x512": ("ydm_ram_1r1w", "test_ram", MAPPED, {"DEPTH": 64, "WIDTH": 512},
                   ("YDM_ASAP7_MACROS",)),
    "ram_24x512": ("ydm_ram_1r1w", "test_ram", MAPPED, {"DEPTH": 24, "WIDTH": 512},
                   ("YDM_ASAP7_MACROS",)),
    "ram_200x70": ("ydm_ram_1r1w", "test_ram", MAPPED, {"DEPTH": 200, "WIDTH": 70},
                   ("YDM_ASAP7_MACROS",)),
}


@pytest.mark.parametrize("config", sorted(CONFIGS))
def test_prim(config):
    top, module, sources, params, defines = CONFIGS[config]
    run(
        f"prim_{config}",
        top,
        module,
        sources=[RTL / "prim" / s for s in sources],
        parameters=params,
        defines={d: 1 for d in defines},
        test_dir=HERE,
        extra_env={
            "PRIM_PARAMS": " ".join(f"{k}={v}" for k, v in params.items()),
            "PRIM_DEFINES": " ".join(defines),
        },
    )
