from .keys import (key_at_corner, key_beside_rule, key_in_rule, key_other_profile, key_outside_corner, random_key,
                   traffic)
from .megaflow import Megaflow, Policy, PolicyRule, expand, expand_field, expansion_size, is_prefix_mask
from .mixes import MIXES, RuleSet, generate, standard_sets
from .profiles import (EthernetPolicy, TunnelPolicy, generate_mixed, generate_profile, profile_keys,
                       random_profile_key)
from .table1 import table1_build, table1_keys, table1_rules, table1_vectors
