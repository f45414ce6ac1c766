"""Body and room scatterer models"""

import math

import numpy as np

# Body points in the body frame: x right, y forward, z up, feet at the origin
POINT_NAMES = ["head", "chest", "abdomen", "pelvis", "arm_l", "arm_r",
               "hand_l", "hand_r", "knee_l", "knee_r", "foot_l", "foot_r"]

REFLECTIVITY = {"head": 0.45, "chest": 1.0, "abdomen": 0.9, "pelvis": 0.7,
                "arm_l": 0.3, "arm_r": 0.3, "hand_l": 0.12, "hand_r": 0.12,
                "knee_l": 0.3, "knee_r": 0.3, "foot_l": 0.15, "foot_r": 0.15}

STANDING = {
    "head": (0.0, 0.0, 1.62), "chest": (0.0, 0.02, 1.35),
    "abdomen": (0.0, 0.02, 1.10), "pelvis": (0.0, 0.0, 0.92),
    "arm_l": (-0.22, 0.0, 1.15), "arm_r": (0.22, 0.0, 1.15),
    "hand_l": (-0.25, 0.0, 0.85), "hand_r": (0.25, 0.0, 0.85),
    "knee_l": (-0.1, 0.03, 0.50), "knee_r": (0.1, 0.03, 0.50),
    "foot_l": (-0.1, 0.05, 0.08), "foot_r": (0.1, 0.05, 0.08),
}

SITTING = {
    "head": (0.0, 0.02, 1.20), "chest": (0.0, 0.0, 0.95),
    "abdomen": (0.0, -0.03, 0.70), "pelvis": (0.0, -0.05, 0.48),
    "arm_l": (-0.22, 0.05, 0.78), "arm_r": (0.22, 0.05, 0.78),
    "hand_l": (-0.2, 0.25, 0.60), "hand_r": (0.2, 0.25, 0.60),
    "knee_l": (-0.1, 0.40, 0.50), "knee_r": (0.1, 0.40, 0.50),
    "foot_l": (-0.1, 0.45, 0.08), "foot_r": (0.1, 0.45, 0.08),
}

BENT = {
    "head": (0.0, 0.65, 0.95), "chest": (0.0, 0.45, 1.05),
    "abdomen": (0.0, 0.20, 1.00), "pelvis": (0.0, -0.05, 0.90),
    "arm_l": (-0.22, 0.50, 0.70), "arm_r": (0.22, 0.50, 0.70),
    "hand_l": (-0.2, 0.50, 0.40), "hand_r": (0.2, 0.50, 0.40),
    "knee_l": (-0.1, 0.05, 0.50), "knee_r": (0.1, 0.05, 0.50),
    "foot_l": (-0.1, 0.05, 0.08), "foot_r": (0.1, 0.05, 0.08),
}


CROUCHED = {
    "head": (0.0, 0.45, 0.80), "chest": (0.0, 0.35, 0.70),
    "abdomen": (0.0, 0.15, 0.58), "pelvis": (0.0, -0.10, 0.50),
    "arm_l": (-0.22, 0.40, 0.45), "arm_r": (0.22, 0.40, 0.45),
    "hand_l": (-0.2, 0.55, 0.06), "hand_r": (0.2, 0.55, 0.06),
    "knee_l": (-0.15, 0.30, 0.45), "knee_r": (0.15, 0.30, 0.45),
    "foot_l": (-0.1, 0.05, 0.08), "foot_r": (0.1, 0.05, 0.08),
}


def lying(height):
    return with_normal({
        "head": (0.0, 1.62, height + 0.08), "chest": (0.0, 1.35, height + 0.1),
        "abdomen": (0.0, 1.10, height + 0.1), "pelvis": (0.0, 0.92, height + 0.08),
        "arm_l": (-0.25, 1.15, height + 0.05), "arm_r": (0.25, 1.15, height + 0.05),
        "hand_l": (-0.25, 0.85, height + 0.03), "hand_r": (0.25, 0.85, height + 0.03),
        "knee_l": (-0.1, 0.50, height + 0.05), "knee_r": (0.1, 0.50, height + 0.05),
        "foot_l": (-0.1, 0.08, height + 0.05), "foot_r": (0.1, 0.08, height + 0.05),
    })


def with_normal(pose):
    """Add the torso normal, perpendicular to the spine from pelvis to head.

    The normal lies in the body's forward and up plane, with the sign that
    points it forward or up. A pose carries it as a direction, so blends and
    tilts turn it with the torso.
    """
    spine_y = pose["head"][1] - pose["pelvis"][1]
    spine_z = pose["head"][2] - pose["pelvis"][2]
    normal_y, normal_z = spine_z, -spine_y
    if normal_y + normal_z < 0:
        normal_y, normal_z = -normal_y, -normal_z
    length = math.hypot(normal_y, normal_z)
    return dict(pose, normal=(0.0, normal_y / length, normal_z / length))


POSES = {"stand": with_normal(STANDING), "sit": with_normal(SITTING),
         "bend": with_normal(BENT), "crouch": with_normal(CROUCHED),
         "bed": lying(0.55), "floor": lying(0.0)}

# Adult breathing range: breaths per minute and peak-to-peak depth in metres
BREATH_RATES = (10.0, 24.0)
BREATH_DEPTHS = (0.002, 0.008)

# Earlier breathing, which the cases written before the torso normal keep
EARLIER_BREATHING = {"breathing": 0.008, "breath_rate": 15.0, "breath_phase": 0.0, "breath_axis": "heading"}


def with_earlier_breathing(body):
    """The body with the earlier breathing options placed after its heading."""
    pinned = {}
    for key, value in body.items():
        pinned[key] = value
        if key == "heading":
            pinned.update(EARLIER_BREATHING)
    return pinned


def smooth(fraction):
    fraction = min(max(fraction, 0.0), 1.0)
    return 0.5 - 0.5 * math.cos(math.pi * fraction)


def blend(pose_a, pose_b, weight):
    result = {name: tuple((1 - weight) * a + weight * b
                          for a, b in zip(pose_a[name], pose_b[name]))
              for name in POINT_NAMES}

    # Turn the normal the short way, since its sign does not change the motion
    normal_a, normal_b = pose_a["normal"], pose_b["normal"]
    sign = -1.0 if sum(a * b for a, b in zip(normal_a, normal_b)) < 0 else 1.0
    mixed = [(1 - weight) * sign * a + weight * b for a, b in zip(normal_a, normal_b)]
    length = math.sqrt(sum(value * value for value in mixed))
    result["normal"] = tuple(value / length for value in mixed) if length > 1e-9 else normal_b
    return result


def tilt(pose, angle, direction):
    """Rotate a pose about the floor axis through the feet, toward direction."""
    dx, dy = math.cos(direction), math.sin(direction)
    result = {}
    for name, (x, y, z) in pose.items():
        along = x * dx + y * dy
        across_x, across_y = x - along * dx, y - along * dy
        new_along = along * math.cos(angle) + z * math.sin(angle)
        new_z = -along * math.sin(angle) + z * math.cos(angle)

        # Keep points above the floor, but turn the normal freely
        if name != "normal":
            new_z = max(new_z, 0.04)
        result[name] = (across_x + new_along * dx, across_y + new_along * dy, new_z)
    return result


class Body:
    """One occupant following a list of timed activities.

    Every activity has a start time in seconds (it may be negative, so a
    short run can begin in the middle of a motion) and a duration. Between
    activities the body holds the last pose. Positions are in the room frame
    with the sensor above the floor origin looking along +y.

    The chest and abdomen move along the torso normal. The breathing rate,
    depth and phase are drawn from the body's own stream rng unless the spec
    gives them. Without a stream (geometry checks only) they take the middle
    of the adult range.
    """

    def __init__(self, spec, rng):
        self.x, self.y = spec.get("position", [0.0, 2.0])
        self.heading = math.radians(spec.get("heading", 90.0))
        self.reflectivity = spec.get("reflectivity", 1.0)
        self.size = spec.get("size", 1.0)
        self.activities = sorted(spec.get("activities", []), key=lambda a: a["start"])
        self.start_pose = spec.get("pose", "stand")
        self.key = spec.get("name", "body")
        self.rng = rng

        # Draw the breathing, then apply the values the spec gives
        if rng is None:
            rate, depth, phase = sum(BREATH_RATES) / 2, sum(BREATH_DEPTHS) / 2, 0.0
        else:
            rate = float(rng.uniform(*BREATH_RATES))
            depth = float(rng.uniform(*BREATH_DEPTHS))
            phase = float(rng.uniform(0.0, 2 * math.pi))
        self.breath_rate = spec.get("breath_rate", rate)
        self.breathing = spec.get("breathing", depth)
        self.breath_phase = math.radians(spec["breath_phase"]) if "breath_phase" in spec else phase
        self.breath_axis = spec.get("breath_axis", "normal")
        if self.breath_axis not in ("normal", "heading"):
            raise ValueError(f"{self.key}: breath_axis must be normal or heading")

    def local_pose(self, t):
        pose = POSES[self.start_pose]
        x, y = self.x, self.y
        heading = self.heading
        for activity in self.activities:
            start = activity["start"]
            if t < start:
                break
            kind = activity["kind"]
            duration = activity.get("duration", 1.0)
            elapsed = min(t - start, duration)
            fraction = elapsed / duration

            if kind == "walk":
                # Walk along the heading with leg and arm swing
                speed = activity.get("speed", 1.0)
                heading = math.radians(activity.get("heading", math.degrees(heading)))
                x += speed * elapsed * math.cos(heading)
                y += speed * elapsed * math.sin(heading)
                if t - start < duration:
                    pose = swing(pose, elapsed, speed)
            elif kind in ("sit", "bed", "stand", "floor"):
                pose = blend(pose, POSES[kind], smooth(fraction))
            elif kind == "bend":
                # Bend down and come back up within the duration
                low = POSES[activity.get("to", "bend")]
                pose = blend(pose, low, math.sin(math.pi * fraction) ** 2)
            elif kind == "arm":
                # Swing one arm forward and back within the duration
                pose = reach(pose, activity.get("side", "right"), activity.get("reach", 0.45),
                             math.sin(math.pi * fraction) ** 2)
            elif kind == "slump":
                pose = blend(pose, POSES[activity.get("to", "floor")], fraction)
            elif kind == "fall":
                # Tip over about the feet with the angle growing as time squared
                side = activity.get("direction", "forward")
                offset = {"forward": 0.0, "left": math.pi / 2,
                          "right": -math.pi / 2, "back": math.pi}[side]
                direction = math.pi / 2 + offset
                collapse = activity.get("collapse", 0.3)
                crouched = blend(pose, POSES["sit"], collapse * smooth(fraction))
                pose = tilt(crouched, (math.pi / 2) * fraction ** 2, direction)
        return pose, x, y, heading

    def points(self, t):
        pose, x, y, heading = self.local_pose(t)
        rotation = heading - math.pi / 2
        cos_r, sin_r = math.cos(rotation), math.sin(rotation)
        breath = self.breath_offset(t)
        normal_x, normal_y, normal_z = pose["normal"]

        # Keep the earlier breathing along the heading, whatever the pose
        if self.breath_axis == "heading":
            normal_x, normal_y, normal_z = 0.0, 1.0, 0.0
        result = []
        for name in POINT_NAMES:
            px, py, pz = (self.size * value for value in pose[name])
            if name in ("chest", "abdomen"):
                px += breath * normal_x
                py += breath * normal_y
                pz += breath * normal_z
            room = (x + px * cos_r - py * sin_r, y + px * sin_r + py * cos_r, pz)
            result.append((f"{self.key}.{name}", room,
                           self.reflectivity * REFLECTIVITY[name]))
        return result

    def breath_offset(self, t):
        """Chest displacement along the torso normal in metres."""
        frequency = self.breath_rate / 60.0
        return 0.5 * self.breathing * math.sin(2 * math.pi * frequency * t + self.breath_phase)


def swing(pose, elapsed, speed):
    """Move legs and arms in a gait cycle of about 1.8 steps per second."""
    phase = 2 * math.pi * 0.9 * elapsed
    stride = 0.35 * min(speed, 1.5)
    result = dict(pose)
    for name, sign in (("knee_l", 1), ("foot_l", 1), ("knee_r", -1), ("foot_r", -1),
                       ("hand_l", -1), ("hand_r", 1), ("arm_l", -0.4), ("arm_r", 0.4)):
        x, y, z = pose[name]
        scale = 0.5 if name.startswith("knee") else 1.0
        result[name] = (x, y + sign * scale * stride * math.sin(phase), z)
    bob = 0.02 * math.sin(2 * phase)
    for name in ("head", "chest", "abdomen", "pelvis", "arm_l", "arm_r"):
        x, y, z = result[name]
        result[name] = (x, y, z + bob)
    return result


def reach(pose, side, distance, weight):
    """Raise the arm and hand of one side forward by up to distance metres."""
    result = dict(pose)
    suffix = "_l" if side == "left" else "_r"
    for name, share in (("arm" + suffix, 0.4), ("hand" + suffix, 1.0)):
        x, y, z = pose[name]
        result[name] = (x, y + share * distance * weight, z + 0.5 * share * distance * weight)
    return result


# Static room scatterers: walls, furniture and the floor edge
ROOMS = {
    "bathroom": [
        ("wall.back", (0.3, 3.6, 1.0), 2.5), ("wall.side", (-1.4, 2.2, 1.2), 1.5),
        ("basin", (1.0, 1.2, 0.85), 0.8), ("tub", (-0.9, 3.0, 0.5), 1.2),
        ("door", (1.3, 3.2, 1.0), 0.9),
    ],
    "bedroom": [
        ("wall.back", (0.5, 6.5, 1.2), 3.0), ("wall.side", (-2.5, 4.0, 1.2), 2.0),
        ("bed.head", (1.8, 4.5, 0.6), 1.5), ("bed.foot", (1.8, 2.8, 0.5), 1.0),
        ("chair", (-1.0, 2.5, 0.5), 0.6), ("cabinet", (-1.8, 5.5, 0.9), 1.4),
        ("lamp", (2.2, 1.5, 1.3), 0.3),
    ],
    "none": [],
}


def room_scatterers(room):
    """Named room, or walls of a width and depth with listed furniture."""
    if isinstance(room, str):
        return [(name, tuple(pos), refl) for name, pos, refl in ROOMS[room]]
    width, depth = room["width"], room["depth"]
    result = [("wall.back", (0.2 * width, depth, 1.1), room.get("wall", 2.5)),
              ("wall.side", (-0.5 * width, 0.6 * depth, 1.2), 0.8 * room.get("wall", 2.5))]
    result.extend((name, tuple(pos), refl) for name, pos, refl in room.get("items", []))
    return result
