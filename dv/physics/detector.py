import numpy as np

# GEOMETRY
LAYERS = 6
RADIUS = np.array([23.0, 35.7, 50.8, 68.6, 88.3, 108.0])  # cm
PHI_MODULES = np.array([16, 24, 32, 44, 56, 68])  # modules around each ring
Z_PITCH = np.array([0.15, 0.15, 0.15, 0.30, 0.30, 0.30])  # cm per z strip
SENSOR_GAP = np.array([0.16, 0.16, 0.26, 0.40, 0.40, 0.40])  # cm between the stub's two sensors
STRIPS = 1024
Z_STRIPS = 32
Z_MODULES = 32
FIELD = 3.8  # T

# superstrip widths as shifts of strips
PHI_SHIFT = np.array([7, 7, 7, 7, 7, 7])
Z_SHIFT = np.array([3, 3, 4, 5, 5, 5])
DONT_CARE = np.array([0, 0, 0, 1, 1, 2])  # outer patterns span 256 and 512 strips

# SECTOR
PHI0_LOW = 1.0
PHI0_WIDTH = 2 * np.pi / 96
INV_PT_MAX = 1 / 3.0  # c/GeV, so pT above 3 GeV/c
ETA_LOW = 0.0
ETA_HIGH = 0.4
Z0_SIGMA = 5.0  # cm
Z0_MAX = 15.0  # cm
D0_MAX = 0.2  # cm, displaced sample only
WINDOW_MARGIN = 4  # strips

PHI_PITCH = 2 * np.pi / (PHI_MODULES * STRIPS)  # rad per strip
Z_LENGTH = Z_STRIPS * Z_PITCH * Z_MODULES


def curvature(inv_pt):
    """Signed curvature in 1/cm for charge over pT in c/GeV."""
    return 0.003 * FIELD * inv_pt


def helix(params, radius):
    """Phi and z of each track where it crosses each radius.

    params holds columns q/pT, phi0, cot theta, z0. d0 is zero, so the circle passes
    through the beam line.
    """
    inv_pt, phi0, cot_theta, z0 = params.T
    rho = curvature(inv_pt)[:, None]
    half_angle = np.arcsin(np.clip(rho * radius[None, :] / 2, -1, 1))
    phi = phi0[:, None] - half_angle
    safe_rho = np.where(np.abs(rho) < 1e-12, 1e-12, rho)
    arc = np.where(np.abs(rho) < 1e-12, radius[None, :], 2 * half_angle / safe_rho)
    z = z0[:, None] + cot_theta[:, None] * arc
    return phi, z, half_angle


def displaced_helix(params, radius):
    """Phi and z of tracks with columns q/pT, phi0, cot theta, z0, d0 at each radius.

    The point of closest approach is d0 (-sin phi0, cos phi0), so a positive d0 lies to the
    left of the direction of flight. The third value is the angle from the track direction
    to the radial direction at the crossing, which is the half angle when d0 is zero.
    """
    inv_pt, phi0, cot_theta, z0, d0 = (column[:, None] for column in params.T)
    rho = curvature(inv_pt)
    chord = np.sqrt((radius[None, :] ** 2 - d0 ** 2) / (1 - rho * d0))
    half_angle = np.arcsin(np.clip(rho * chord / 2, -1, 1))
    x = -d0 * np.sin(phi0) + chord * np.cos(phi0 - half_angle)
    y = d0 * np.cos(phi0) + chord * np.sin(phi0 - half_angle)
    phi = np.arctan2(y, x)
    safe_rho = np.where(np.abs(rho) < 1e-12, 1e-12, rho)
    arc = np.where(np.abs(rho) < 1e-12, chord, 2 * half_angle / safe_rho)
    z = z0 + cot_theta * arc
    return phi, z, phi - (phi0 - 2 * half_angle)


def generate_tracks(rng, count, d0_max=None):
    """Tracks as rows of q/pT, phi0, cot theta, z0 and, with d0_max, a uniform d0."""
    inv_pt = rng.uniform(-INV_PT_MAX, INV_PT_MAX, count)
    phi0 = rng.uniform(PHI0_LOW, PHI0_LOW + PHI0_WIDTH, count)
    eta = rng.uniform(ETA_LOW, ETA_HIGH, count)
    z0 = np.clip(rng.normal(0.0, Z0_SIGMA, count), -Z0_MAX, Z0_MAX)
    if d0_max is None:
        return np.column_stack([inv_pt, phi0, np.sinh(eta), z0])
    d0 = rng.uniform(-d0_max, d0_max, count)
    return np.column_stack([inv_pt, phi0, np.sinh(eta), z0, d0])


# RAW STUBS
def raw_stubs(params):
    """Module phi index, module z index, strip, z strip and bend of every track on every layer.

    Modules tile each cylinder without overlap, so a track gives exactly one stub per layer.
    """
    if params.shape[1] == 5:
        phi, z, half_angle = displaced_helix(params, RADIUS)
    else:
        phi, z, half_angle = helix(params, RADIUS)
    phi_units = phi / PHI_PITCH[None, :]
    global_strip = np.floor(phi_units).astype(np.int64)
    z_units = (z + Z_LENGTH[None, :] / 2) / Z_PITCH[None, :]
    global_z = np.floor(z_units).astype(np.int64)
    module_phi = global_strip // STRIPS
    strip = global_strip % STRIPS
    module_z = global_z // Z_STRIPS
    zstrip = global_z % Z_STRIPS

    # bend in half strips between the two sensors of the stub
    pitch_cm = PHI_PITCH * RADIUS
    bend = np.rint(-2 * SENSOR_GAP[None, :] * np.tan(half_angle) / pitch_cm[None, :])
    bend = np.clip(bend, -16, 15).astype(np.int64)

    inside = (module_z >= 0) & (module_z < Z_MODULES)
    return module_phi, module_z, strip, zstrip, bend, inside


def module_id(module_phi, module_z):
    return (module_phi << 5) | module_z


def stub_word(module_phi, module_z, strip, zstrip, bend):
    return (module_id(module_phi, module_z) << 20) | (strip << 10) | (zstrip << 5) | (bend & 31)


# MODULE MAP
def sector_window(layer):
    """Strip and z-module range that tracks of the sector can reach on a layer."""
    radius = RADIUS[layer]
    bend_max = np.arcsin(curvature(INV_PT_MAX) * radius / 2)
    phi_low = PHI0_LOW - bend_max
    phi_high = PHI0_LOW + PHI0_WIDTH + bend_max
    strip_low = int(np.floor(phi_low / PHI_PITCH[layer])) - WINDOW_MARGIN
    strip_high = int(np.floor(phi_high / PHI_PITCH[layer])) + WINDOW_MARGIN

    cot_high = np.sinh(ETA_HIGH)
    arc_high = 2 * np.arcsin(curvature(INV_PT_MAX) * radius / 2) / curvature(INV_PT_MAX)
    z_low = -Z0_MAX + min(0.0, np.sinh(ETA_LOW) * radius)
    z_high = Z0_MAX + cot_high * arc_high
    half_length = Z_LENGTH[layer] / 2
    module_z_low = int(np.floor((z_low + half_length) / (Z_STRIPS * Z_PITCH[layer])))
    module_z_high = int(np.floor((z_high + half_length) / (Z_STRIPS * Z_PITCH[layer])))
    return strip_low, strip_high, max(module_z_low, 0), min(module_z_high, Z_MODULES - 1)


def build_module_map():
    """Map entries per layer as a dict from module ID to the 48-bit word."""
    maps = []
    for layer in range(LAYERS):
        strip_low, strip_high, module_z_low, module_z_high = sector_window(layer)
        module_phi_low = strip_low // STRIPS
        module_phi_high = strip_high // STRIPS
        zbits = 5 - Z_SHIFT[layer]
        entries = {}
        ss_base = 0
        for module_phi in range(module_phi_low, module_phi_high + 1):
            low = max(strip_low - module_phi * STRIPS, 0)
            high = min(strip_high - module_phi * STRIPS, STRIPS - 1)
            phi_superstrips = ((high - low) >> PHI_SHIFT[layer]) + 1
            for module_z in range(module_z_low, module_z_high + 1):
                entries[int(module_id(module_phi, module_z))] = pack_map_entry(
                    in_sector=1, phi_low=low, phi_high=high, ss_base=ss_base,
                    phi_shift=PHI_SHIFT[layer], z_shift=Z_SHIFT[layer],
                    phi_pos=module_phi - module_phi_low, z_pos=module_z)
                ss_base += phi_superstrips << zbits
        if ss_base > 1024:
            raise ValueError(f"layer {layer} needs {ss_base} superstrips")
        maps.append(entries)
    return maps


def pack_map_entry(in_sector, phi_low, phi_high, ss_base, phi_shift, z_shift, phi_pos, z_pos):
    return ((int(in_sector) << 47) | (int(phi_low) << 37) | (int(phi_high) << 27)
            | (int(ss_base) << 17) | (int(phi_shift) << 14) | (int(z_shift) << 11)
            | (int(phi_pos) << 5) | int(z_pos))


def map_arrays(maps):
    """The map words as a (layer, module ID) array, zero where no entry is written."""
    table = np.zeros((LAYERS, 4096), dtype=np.int64)
    for layer, entries in enumerate(maps):
        for module, word in entries.items():
            table[layer, module] = word
    return table


# NOISE
def noise_stubs(rng, maps, layer, count):
    """Stub words spread uniformly over the sector window of one layer."""
    modules = np.array(sorted(maps[layer]), dtype=np.int64)
    words = np.array([maps[layer][m] for m in modules], dtype=np.int64)
    low = (words >> 37) & 1023
    high = (words >> 27) & 1023
    widths = (high - low + 1).astype(float)
    pick = rng.choice(len(modules), size=count, p=widths / widths.sum())
    strip = low[pick] + rng.integers(0, high[pick] - low[pick] + 1)
    zstrip = rng.integers(0, Z_STRIPS, count)
    bend = rng.integers(-16, 16, count)
    return (modules[pick] << 20) | (strip << 10) | (zstrip << 5) | (bend & 31)
