import random
from dataclasses import dataclass

from dv.model.formats import Key

from .megaflow import Megaflow, Policy, PolicyRule, expand, expansion_size, full_mask

V4_MAPPED = 0xFFFF << 32
V6_BASE = 0x20010DB8 << 96
WELL_KNOWN_PORTS = (22, 53, 80, 123, 179, 443, 3306, 4789, 5432, 6379, 8080, 8443)
# port masks with one or two holes, as a controller writes them for sparse port sets
HOLED_PORT_MASKS = (0xFEFF, 0xFFBF, 0xFFF7, 0xDFFF, 0xFDFE, 0xF7EF)
PROTOCOLS = (6, 17, 1)
CONTEXT_TAG_MASK = 0xC0000000


@dataclass(frozen=True)
class Mix:
    name: str
    policy_rules: tuple
    tenant_match: float
    exact_context: bool
    src_lengths: tuple
    dst_lengths: tuple
    v6_share: float
    proto_match: float
    dport: tuple
    sport: tuple
    dscp_match: float


# port choice weights: (exact, range prefix, holed mask, wildcard)
MIXES = {
    "acl": Mix("acl", (24, 48), 0.3, True, (0, 8, 16, 24, 32), (16, 24, 32), 0.1, 0.85,
               (0.6, 0.2, 0.1, 0.1), (0.05, 0.1, 0.05, 0.8), 0.0),
    "fw": Mix("fw", (16, 40), 0.5, False, (0, 0, 8, 16, 24), (0, 8, 16, 24, 32), 0.05, 0.6,
              (0.35, 0.35, 0.1, 0.2), (0.1, 0.3, 0.1, 0.5), 0.05),
    "ipc": Mix("ipc", (20, 40), 0.4, False, (16, 24, 28, 32), (16, 24, 28, 32), 0.3, 0.95,
               (0.4, 0.2, 0.1, 0.3), (0.2, 0.1, 0.05, 0.65), 0.3),
}


def prefix(width, length):
    return full_mask(width) ^ full_mask(width - length)


class _PolicyMaker:
    def __init__(self, mix, rng):
        self.mix = mix
        self.rng = rng
        self.tenants = [rng.getrandbits(16) for _ in range(4)]
        self.v4_nets = [(10 << 24) | (rng.randrange(16) << 16), (192 << 24) | (168 << 16), (172 << 24) | (16 << 16)]
        self.v6_nets = [V6_BASE | (rng.getrandbits(16) << 80) for _ in range(3)]

    def address(self, v6):
        rng = self.rng
        if v6:
            return rng.choice(self.v6_nets) | (rng.getrandbits(16) << 64) | rng.getrandbits(64)
        return V4_MAPPED | rng.choice(self.v4_nets) | rng.getrandbits(16)

    def address_match(self, lengths, v6):
        length = self.rng.choice(lengths)
        if length == 0:
            return 0, 0
        length = min(128, length * 2 + 48) if v6 else 96 + length
        mask = prefix(128, length)
        return self.address(v6) & mask, mask

    def port_match(self, weights):
        rng = self.rng
        kind = rng.choices(range(4), weights)[0]
        if kind == 0:
            return rng.choice(WELL_KNOWN_PORTS), 0xFFFF
        if kind == 1:
            length = rng.choice((1, 4, 6, 8, 12))
            mask = prefix(16, length)
            return rng.getrandbits(16) & mask, mask
        if kind == 2:
            mask = rng.choice(HOLED_PORT_MASKS)
            return rng.choice(WELL_KNOWN_PORTS) & mask, mask
        return 0, 0

    def rule(self, priority):
        mix, rng = self.mix, self.rng
        v6 = rng.random() < mix.v6_share
        values = [0] * 7
        masks = [0] * 7
        if rng.random() < mix.tenant_match:
            values[0], masks[0] = rng.choice(self.tenants) << 16, 0xFFFF0000
        values[1], masks[1] = self.address_match(mix.src_lengths, v6)
        values[2], masks[2] = self.address_match(mix.dst_lengths, v6)
        if rng.random() < mix.proto_match:
            values[5], masks[5] = rng.choice(PROTOCOLS), 0xFF
            if values[5] != 1:
                values[4], masks[4] = self.port_match(mix.dport)
                values[3], masks[3] = self.port_match(mix.sport)
        if rng.random() < mix.dscp_match:
            values[6], masks[6] = rng.randrange(64) << 2, 0xFC
        return PolicyRule(priority, tuple(values), tuple(masks))

    def packet(self, rule=None):
        rng = self.rng
        v6 = rule is not None and (rule.masks[1] | rule.masks[2]) and not (
            (rule.values[1] | rule.values[2]) >> 32 & 0xFFFF == 0xFFFF)
        fields = [
            (rng.choice(self.tenants) << 16) | rng.getrandbits(16),
            self.address(v6),
            self.address(v6),
            rng.choice(WELL_KNOWN_PORTS) if rng.random() < 0.3 else rng.getrandbits(16),
            rng.choice(WELL_KNOWN_PORTS) if rng.random() < 0.6 else rng.getrandbits(16),
            rng.choice(PROTOCOLS),
            rng.getrandbits(8),
        ]
        if rule is not None:
            fields = [(f & ~m) | (v & m) for f, v, m in zip(fields, rule.values, rule.masks)]
        return Key(*fields)


@dataclass
class RuleSet:
    mix: str
    seed: int
    policy: Policy
    megaflows: list
    skipped: int
    # the policy maker of a profile set, which also draws its packets
    source: object = None

    @property
    def rules(self):
        return [rule for megaflow in self.megaflows for rule in megaflow.entries]

    def flows_of(self, rules):
        return sorted({rule.flow for rule in rules})


def generate(mix="acl", seed=1, target_rules=300, max_flows=1024, max_expansion=8, first_flow=0, context_tag=None,
             patience=None):
    """Megaflows derived from a random policy as a vSwitch derives its cache, with fixed seeds.

    Packets, most of them aimed at a policy rule, are looked up in the policy; each gives the
    megaflow of the bits its lookup needed. Megaflows whose prefix expansion would exceed
    max_expansion entries are skipped and counted. A `context_tag` (0 to 3) is placed in context
    bits [31:30] of every tenant and megaflow, which keeps sets of different policies apart. With
    `patience`, the draw stops after that many packets in a row that give no new megaflow.
    """
    rng = random.Random(f"{mix}:{seed}")
    shape = MIXES[mix]
    maker = _PolicyMaker(shape, rng)
    if context_tag is not None:
        maker.tenants = [(tenant & 0x3FFF) | (context_tag << 14) for tenant in maker.tenants]
    count = rng.randint(*shape.policy_rules)
    priorities = rng.sample(range(1, 1000), count)
    policy = Policy([maker.rule(priority) for priority in priorities])
    always = (0xFFFFFFFF if shape.exact_context else 0, 0, 0, 0, 0, 0, 0)
    if context_tag is not None:
        always = (always[0] | CONTEXT_TAG_MASK,) + always[1:]

    def packet():
        return maker.packet(rng.choice(policy.rules[:-1]) if rng.random() < 0.8 else None)

    megaflows, skipped = derive(policy, packet, always, target_rules, max_flows, max_expansion, first_flow,
                               patience=patience)
    return RuleSet(mix, seed, policy, megaflows, skipped)


def derive(policy, packet, always, target_rules, max_flows, max_expansion, first_flow, profile=0, patience=None):
    """Megaflows of the packets that `packet()` draws, with the bits of `always` added to every mask.

    Adding one fixed mask to every megaflow keeps them apart, because two packets that agree on a
    megaflow's bits still take the same path through the policy.
    """
    megaflows = []
    seen = set()
    total = 0
    skipped = 0
    attempts = 0
    idle = 0
    while total < target_rules and len(megaflows) < max_flows and attempts < 50 * target_rules:
        attempts += 1
        idle += 1
        if patience is not None and idle > patience:
            break
        drawn = packet()
        _, mask = policy.lookup(drawn)
        mask = Key(*(m | a for m, a in zip(mask, always)))
        value = Key(*(p & m for p, m in zip(drawn, mask)))
        if (value, mask) in seen:
            continue
        seen.add((value, mask))
        size = expansion_size(mask)
        if size > max_expansion or total + size > target_rules:
            skipped += 1
            continue
        flow = first_flow + len(megaflows)
        megaflows.append(Megaflow(flow, value, mask, expand(flow, value, mask, profile), profile))
        total += size
        idle = 0
    return megaflows, skipped


def standard_sets(target_rules=300):
    """The fixed-seed sets the self-check and the random tests use."""
    return [generate(mix, seed, target_rules) for mix in ("acl", "fw", "ipc") for seed in (1, 2)]

