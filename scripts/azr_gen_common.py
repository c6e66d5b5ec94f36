# ============================================================================
# azr_gen_common.py : checks and paths shared by the table generators
# ============================================================================

import os

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)


class CheckFailed(Exception):
    pass


def require(condition, message):
    if not condition:
        raise CheckFailed(message)
