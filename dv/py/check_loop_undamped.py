#!/usr/bin/env python3
import sys

from check_loop import main

if __name__ == "__main__":
    sys.exit(main(judge_undamped=True))
