#pragma once

#include "bza_model.h"
