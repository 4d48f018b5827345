def route(dest):
    """Looping algorithm. dest[i] is the output that input i must reach.

    Returns control[stage][switch], 1 meaning crossed. Switches of one stage are
    numbered with the upper subnetwork's switches ahead of the lower one's.
    """
    ports = len(dest)
    if ports == 2:
        return [[int(dest[0] == 1)]]
    half = ports // 2
    source = [0] * ports
    for i, o in enumerate(dest):
        source[o] = i

    # two-colour the inputs: 0 upper, 1 lower
    side = [-1] * ports
    for start in range(0, ports, 2):
        if side[start] != -1:
            continue
        node = start
        while side[node] == -1:
            side[node] = 0
            partner = source[dest[node] ^ 1]  # must use the lower network
            side[partner] = 1
            node = partner ^ 1  # its switch mate goes upper

    upper = [0] * half
    lower = [0] * half
    for i in range(ports):
        if side[i] == 0:
            upper[i // 2] = dest[i] // 2
        else:
            lower[i // 2] = dest[i] // 2
    first = [side[2 * i] for i in range(half)]
    last = [side[source[2 * j]] for j in range(half)]

    inner_upper = route(upper)
    inner_lower = route(lower)
    middle = [a + b for a, b in zip(inner_upper, inner_lower)]
    return [first] + middle + [last]


def complete(partial, ports):
    """Fill unused inputs with unused outputs in ascending order."""
    dest = list(partial)
    used = {o for o in dest if o is not None}
    free = iter(o for o in range(ports) if o not in used)
    return [o if o is not None else next(free) for o in dest]


def simulate(control, values, reverse=False):
    """Push values through the flat network: unshuffle wiring going in, shuffle coming out."""
    ports = len(values)
    levels = ports.bit_length() - 1
    count = 2 * levels - 1
    data = list(values)
    order = range(count - 1, -1, -1) if reverse else range(count)
    for s in order:
        if reverse:
            data = wire(data, s, levels, inverse=True)
        for w in range(ports // 2):
            if control[s][w]:
                data[2 * w], data[2 * w + 1] = data[2 * w + 1], data[2 * w]
        if not reverse:
            data = wire(data, s, levels, inverse=False)
    return data


def wire(data, stage, levels, inverse):
    """Links after a stage. Returns data moved to the next stage's ports (or back)."""
    ports = len(data)
    count = 2 * levels - 1
    if stage == count - 1:
        return list(data)
    if stage < levels - 1:
        block = ports >> stage
        link = [(p // block) * block + (p % 2) * (block // 2) + (p % block) // 2 for p in range(ports)]
    else:
        block = ports >> (count - 2 - stage)
        link = [(p // block) * block + 2 * ((p % block) % (block // 2)) + (p % block) // (block // 2)
                for p in range(ports)]
    out = [None] * ports
    for p in range(ports):
        if inverse:
            out[p] = data[link[p]]
        else:
            out[link[p]] = data[p]
    return out


def check(control, dest):
    """True when the network carries input i to output dest[i], both ways."""
    ports = len(dest)
    forward = simulate(control, list(range(ports)))
    if any(forward[dest[i]] != i for i in range(ports)):
        return False
    back = simulate(control, forward, reverse=True)
    return back == list(range(ports))


def pack(control):
    """Flat control word, bit index stage * switches + switch."""
    bits = 0
    switches = len(control[0])
    for s, stage in enumerate(control):
        for w, bit in enumerate(stage):
            if bit:
                bits |= 1 << (s * switches + w)
    return bits
