import random
from dataclasses import dataclass

from dv.model.formats import PROFILE_ETH, PROFILE_TUNNEL, Key

from .keys import random_key
from .megaflow import Policy, PolicyRule, full_mask
from .mixes import V4_MAPPED, RuleSet, derive, generate, prefix
from .split import key_beside_megaflow, key_in_megaflow

# Ethernet-only layout
MAC_SHIFT = 80
MAC_MASK = prefix(128, 48)
OUI_MASK = prefix(128, 24)
BROADCAST = full_mask(48)
TAG_PRESENT = 0x8000
TAG_VID_MASK = 0xFFF8
ETHERTYPES = (0x0800, 0x86DD, 0x0806, 0x8847, 0x88CC, 0x88F7)
ETHERTYPE_WEIGHTS = (0.55, 0.2, 0.1, 0.05, 0.05, 0.05)

# tunnel-outer layout
VXLAN_PORT = 4789
GENEVE_PORT = 6081
TUNNEL_PORTS = (VXLAN_PORT, GENEVE_PORT)


def mac_field(mac):
    return mac << MAC_SHIFT


def vlan_tag(vid, pcp=0):
    return TAG_PRESENT | (vid << 3) | pcp


def tag_of(key, inner=False):
    """The outer tag, or the inner tag from the protocol and traffic-class containers."""
    if inner:
        return (key.proto << 8) | key.tclass
    return key.dst_port


def inner_tag_fields(tag, mask):
    return (tag >> 8, tag & 0xFF), (mask >> 8, mask & 0xFF)


def vni_fields(vni):
    """The VNI split over the source-port (bits 23:8) and protocol (bits 7:0) containers."""
    return vni >> 8, vni & 0xFF


def vni_of(key):
    return (key.src_port << 8) | key.proto


@dataclass(frozen=True)
class Port:
    ctx: int
    trunk: bool
    vlans: tuple
    # outer VID to inner VIDs carried double-tagged on a trunk
    stacked: tuple = ()


def _rule(priority, **fields):
    values = [0] * 7
    masks = [0] * 7
    names = ("ctx", "src_addr", "dst_addr", "src_port", "dst_port", "proto", "tclass")
    for name, (value, mask) in fields.items():
        index = names.index(name)
        values[index], masks[index] = value & mask, mask
    return PolicyRule(priority, tuple(values), tuple(masks))


class EthernetPolicy:
    """A learning bridge with access and trunk ports, a few static MACs and EtherType rules.

    Every megaflow takes the context, both MACs and the outer tag's presence and VID exactly, as a
    learning switch does, and leaves the priority open. Untagged and priority-tagged (VID 0) frames
    of an access port have different tags, so they always give different megaflows.
    """

    def __init__(self, rng, ports=8, vlans=6, hosts=48, trunk_share=0.4, stacked=True, ethertype_rules=True,
                 single_tagged=False):
        self.rng = rng
        self.single_tagged = single_tagged
        tenant = rng.getrandbits(16) << 16
        self.vlans = rng.sample(range(2, 4095), vlans)
        self.ports = []
        for index in range(ports):
            trunk = single_tagged or rng.random() < trunk_share
            members = tuple(rng.sample(self.vlans, rng.randint(2, len(self.vlans)))) if trunk else (
                rng.choice(self.vlans),)
            inner = ()
            if trunk and stacked and not single_tagged and rng.random() < 0.5:
                inner = ((members[0], tuple(rng.sample(range(1, 4095), 3))),)
            self.ports.append(Port(tenant | (index + 1), trunk, members, inner))
        self.replay = None
        self.hosts = {vlan: [rng.getrandbits(48) & ~(1 << 40) for _ in range(hosts)] for vlan in self.vlans}
        self.policy = Policy(self._rules(ethertype_rules))

    def _rules(self, ethertype_rules):
        rng = self.rng
        rules = []
        priority = 900
        if ethertype_rules:
            rules.append(_rule(priority, src_port=(0x88CC, 0xFFFF)))
            priority -= 1
            rules.append(_rule(priority, src_port=(0x88F7, 0xFFFF), dst_addr=(mac_field(BROADCAST), MAC_MASK)))
            priority -= 1
        for vlan in rng.sample(self.vlans, 2):
            rules.append(_rule(priority, dst_port=(vlan_tag(vlan), TAG_VID_MASK),
                               dst_addr=(mac_field(rng.choice(self.hosts[vlan])), MAC_MASK)))
            priority -= 1
        rules.append(_rule(priority, src_addr=(mac_field(rng.getrandbits(24) << 24), OUI_MASK)))
        priority -= 1
        for port in self.ports:
            if ethertype_rules and rng.random() < 0.3:
                rules.append(_rule(priority, ctx=(port.ctx, full_mask(32)), src_port=(0x0806, 0xFFFF)))
                priority -= 1
            if port.trunk:
                for outer, inners in port.stacked:
                    for inner in inners:
                        (proto, tclass), (proto_mask, tclass_mask) = inner_tag_fields(vlan_tag(inner), TAG_VID_MASK)
                        rules.append(_rule(priority, ctx=(port.ctx, full_mask(32)),
                                           dst_port=(vlan_tag(outer), TAG_VID_MASK), proto=(proto, proto_mask),
                                           tclass=(tclass, tclass_mask)))
                        priority -= 1
                for vlan in port.vlans:
                    rules.append(_rule(priority, ctx=(port.ctx, full_mask(32)), dst_port=(vlan_tag(vlan), TAG_VID_MASK)))
                    priority -= 1
            else:
                rules.append(_rule(priority, ctx=(port.ctx, full_mask(32)), dst_port=(0, TAG_PRESENT)))
                priority -= 1
                rules.append(_rule(priority, ctx=(port.ctx, full_mask(32)), dst_port=(vlan_tag(0), TAG_VID_MASK)))
                priority -= 1
            rules.append(_rule(priority, ctx=(port.ctx, full_mask(32))))
            priority -= 1
        return rules

    @property
    def always(self):
        return (full_mask(32), MAC_MASK, MAC_MASK, 0, TAG_VID_MASK, 0, 0)

    # An untagged access frame is sometimes sent again priority-tagged, so that the set holds both megaflows
    # of one port and MAC pair.
    def packet(self):
        rng = self.rng
        if self.replay is not None and rng.random() < 0.3:
            key, self.replay = self.replay, None
            return key._replace(dst_port=vlan_tag(0, rng.randrange(8)))
        port = rng.choice(self.ports)
        proto = tclass = 0
        if port.trunk:
            vlan = rng.choice(port.vlans + (rng.randrange(1, 4095),)) if rng.random() < 0.1 else rng.choice(port.vlans)
            tag = vlan_tag(vlan, rng.randrange(8))
            stacked = [inners for outer, inners in port.stacked if outer == vlan]
            if stacked and rng.random() < 0.7:
                inner = vlan_tag(rng.choice(stacked[0] + (rng.randrange(1, 4095),)), rng.randrange(8))
                proto, tclass = inner >> 8, inner & 0xFF
        else:
            vlan = port.vlans[0]
            kind = rng.random()
            if kind < 0.5:
                tag = 0
            elif kind < 0.85:
                tag = vlan_tag(0, rng.randrange(8))
            else:
                tag = vlan_tag(rng.randrange(1, 4095), rng.randrange(8))
        hosts = self.hosts.get(vlan) or self.hosts[port.vlans[0]]
        destination = BROADCAST if rng.random() < 0.05 else rng.choice(hosts)
        source = rng.choice(hosts) if rng.random() < 0.7 else rng.getrandbits(48) & ~(1 << 40)
        ethertype = rng.choices(ETHERTYPES, ETHERTYPE_WEIGHTS)[0]
        key = Key(port.ctx, mac_field(source), mac_field(destination), ethertype, tag, proto, tclass, PROFILE_ETH)
        if not port.trunk and tag == 0:
            self.replay = key
        return key


class TunnelPolicy:
    """A tunnel endpoint: local VTEP addresses and subnets, allowed remote subnets, VXLAN and Geneve, and VNIs.

    Every megaflow takes the VNI and the UDP destination port exactly, as a decapsulating switch does,
    and the outer addresses to the prefixes the policy looked at, or exactly when asked.
    """

    def __init__(self, rng, local=4, remote_nets=6, vnis=16, exact_source=False, exact_destination=False,
                 v6_share=0.2):
        self.rng = rng
        self.exact_source = exact_source
        self.exact_destination = exact_destination
        self.uplink = (rng.getrandbits(16) << 16) | 0xFF00
        self.v6_share = v6_share
        # a local endpoint is one address or a subnet of them
        self.local = []
        for _ in range(local):
            length = rng.choice((128, 128, 124, 120))
            self.local.append((self._address(rng.random() < v6_share) & prefix(128, length), length))
        self.remote = []
        for _ in range(remote_nets):
            v6 = rng.random() < v6_share
            length = rng.choice((120, 112)) if v6 else rng.choice((120, 116, 112))
            self.remote.append((self._address(v6) & prefix(128, length), length))
        self.vnis = rng.sample(range(1, 1 << 24), vnis)
        self.policy = Policy(self._rules())

    def _address(self, v6):
        if v6:
            return (0x20010DB8 << 96) | (self.rng.getrandbits(32) << 64) | self.rng.getrandbits(64)
        return V4_MAPPED | (10 << 24) | self.rng.getrandbits(24)

    def _rules(self):
        rng = self.rng
        rules = []
        priority = 900
        # blocked remotes inside allowed nets
        for net, length in rng.sample(self.remote, 2):
            rules.append(_rule(priority, src_addr=(net | rng.getrandbits(128 - length), prefix(128, min(128, length + 4)))))
            priority -= 1
        for address, length in self.local:
            for port in TUNNEL_PORTS:
                for vni in rng.sample(self.vnis, len(self.vnis) // 2):
                    high, low = vni_fields(vni)
                    rules.append(_rule(priority, dst_addr=(address, prefix(128, length)), dst_port=(port, 0xFFFF),
                                       src_port=(high, 0xFFFF), proto=(low, 0xFF)))
                    priority -= 1
                rules.append(_rule(priority, dst_addr=(address, prefix(128, length)), dst_port=(port, 0xFFFF)))
                priority -= 1
        for net, length in self.remote:
            rules.append(_rule(priority, src_addr=(net, prefix(128, length))))
            priority -= 1
        rules.append(_rule(priority, tclass=(0xB8, 0xFC)))
        return rules

    @property
    def always(self):
        source = full_mask(128) if self.exact_source else 0
        destination = full_mask(128) if self.exact_destination else 0
        return (full_mask(32), source, destination, 0xFFFF, 0xFFFF, 0xFF, 0)

    def packet(self):
        rng = self.rng
        if rng.random() < 0.9:
            net, length = rng.choice(self.remote)
            source = net | rng.getrandbits(128 - length)
        else:
            source = self._address(rng.random() < self.v6_share)
        if rng.random() < 0.9:
            address, length = rng.choice(self.local)
            destination = address | rng.getrandbits(128 - length) if length < 128 else address
        else:
            destination = self._address(False)
        vni = rng.choice(self.vnis) if rng.random() < 0.9 else rng.randrange(1 << 24)
        port = rng.choice(TUNNEL_PORTS) if rng.random() < 0.95 else rng.getrandbits(16)
        high, low = vni_fields(vni)
        return Key(self.uplink, source, destination, high, port, low, rng.getrandbits(8), PROFILE_TUNNEL)


def random_profile_key(rng, profile):
    """A random key in the container layout of its profile, with the unused container bits zero."""
    if profile == PROFILE_ETH:
        return Key(rng.getrandbits(32), mac_field(rng.getrandbits(48)), mac_field(rng.getrandbits(48)),
                   rng.choice(ETHERTYPES), rng.choice((0, vlan_tag(rng.randrange(4096), rng.randrange(8)))),
                   *(divmod(rng.choice((0, vlan_tag(rng.randrange(4096), rng.randrange(8)))), 256)), PROFILE_ETH)
    return random_key(rng, profile)


def profile_keys(megaflows, count, seed=1, weights=(0.5, 0.15, 0.15, 0.2)):
    """Keys for a set of megaflows of several profiles: inside one, one bit beside one, inside one but of
    another profile, and random in the layout of a profile that the set holds."""
    rng = random.Random(seed)
    profiles = sorted({megaflow.profile for megaflow in megaflows}) or [0]
    keys = []
    for _ in range(count):
        choice = rng.choices(range(4), weights)[0]
        if choice == 3 or not megaflows:
            keys.append(random_profile_key(rng, rng.choice(profiles)))
            continue
        megaflow = rng.choice(megaflows)
        if choice == 0:
            keys.append(key_in_megaflow(megaflow, rng))
        elif choice == 1:
            keys.append(key_beside_megaflow(megaflow, rng))
        else:
            key = key_in_megaflow(megaflow, rng)
            keys.append(key._replace(profile=rng.choice([p for p in range(4) if p != megaflow.profile])))
    return keys


PROFILE_POLICIES = {"eth": (EthernetPolicy, PROFILE_ETH), "tunnel": (TunnelPolicy, PROFILE_TUNNEL)}


def generate_profile(kind="eth", seed=1, target_rules=300, max_flows=1024, max_expansion=8, first_flow=0,
                     patience=None, **options):
    """Ethernet-only ("eth") or tunnel-outer ("tunnel") megaflows from a random policy, with fixed seeds."""
    make, profile = PROFILE_POLICIES[kind]
    rng = random.Random(f"{kind}:{seed}")
    source = make(rng, **options)
    megaflows, skipped = derive(source.policy, source.packet, source.always, target_rules, max_flows,
                                max_expansion, first_flow, profile, patience)
    return RuleSet(kind, seed, source.policy, megaflows, skipped, source)


def generate_mixed(seed=1, target_rules=600, max_flows=1024, mixes=("acl", "fw", "ipc", "eth", "tunnel"),
                   max_expansion=8):
    """IP mixes, Ethernet-only and tunnel-outer megaflows in one set, with flow indices that do not repeat.

    Each IP mix gets its own context tag, because megaflows of two policies can overlap.
    """
    sets = []
    share = target_rules // len(mixes)
    flows = max_flows // len(mixes)
    first = 0
    ip_sets = 0
    for mix in mixes:
        if mix in PROFILE_POLICIES:
            rule_set = generate_profile(mix, seed, share, flows, max_expansion, first)
        else:
            rule_set = generate(mix, seed, share, flows, max_expansion, first, context_tag=ip_sets)
            ip_sets += 1
        sets.append(rule_set)
        first += len(rule_set.megaflows)
    return sets
