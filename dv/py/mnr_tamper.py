#!/usr/bin/env python3
"""ADC stimulus with an early copy of the ranging sequence injected."""

import argparse
import sys

import mnr_channel


def main():
    parser = argparse.ArgumentParser(description=__doc__, add_help=False)
    parser.add_argument("--advance", type=float, default=0.0, help="samples ahead of the first path")
    parser.add_argument("--copy-db", type=float, help="copy power against the first path, none for no copy")
    args, rest = parser.parse_known_args()
    if args.copy_db is None:
        print("[tamper] no copy injected")
    else:
        print(f"[tamper] copy {args.advance} samples early at {args.copy_db} dB")

        # Wrap the frame that the channel model builds, so its own options stay as they are
        build_frame = mnr_channel.build_frame
        mnr_channel.build_frame = lambda options: mnr_channel.early_copy(
            build_frame(options), args.advance, args.copy_db)
    sys.argv = [sys.argv[0]] + rest
    return mnr_channel.main()


if __name__ == "__main__":
    sys.exit(main())
