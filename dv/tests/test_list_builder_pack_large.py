# =============================================================================
# test_list_builder_pack_large.py : list packer with 32 banks
# =============================================================================

from test_list_builder_pack import (  # noqa: F401
    test_capacity,
    test_drain_and_reset,
    test_exclusions,
    test_list_sizes,
    test_model_walk,
    test_random_streams,
    test_rate,
    test_row_errors,
    test_short_lists,
    test_walk_errors,
)
